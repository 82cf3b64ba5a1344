// Sideload traffic through a zeroize

  // A zeroize takes 260 cycles: zeroize_busy reads as clear and zeroize_done as set
  // from cycle 260, cycle 0 being the ready cycle of the ZEROIZE write (Zeroize)
  localparam int unsigned ZS_END_BOUND = 260;

  // The ZEROIZE write completes 20 cycles after the traffic starts, every acknowledge
  // from cycle 2 of the zeroize on is an error, and the traffic runs on for 2,000
  // cycles past the bound
  localparam int unsigned ZS_ZEROIZE_AT = 20;
  localparam int unsigned ZS_ERROR_FROM = 2;
  localparam int unsigned ZS_TRAFFIC_PAST = 2000;

  typedef struct {
    int unsigned  cycle;
    int unsigned  port;
    int unsigned  slot;
    logic         err;
    logic [255:0] key;
  } zs_ack_t;

  zs_ack_t zs_acks[$];
  bit zs_stop = 1'b0;
  int unsigned zs_running = 0;
  int unsigned zs_first_cycle = 0;
  int unsigned zs_irq_cycle = 0;
  int unsigned zs_quiet_cycles = 0;
  int unsigned zs_watched = 0;

  task test_zeroize_sideload();
    start_device(0);
    load_record("nvm");
    zs_reference("zq");
    zs_variant("z2");
    zs_variant("z4");
  endtask

  // Note the first cycle from cycle from to cycle last with o_irq high, zeroize_done
  // being its only enabled cause
  task automatic zs_watch_irq(int unsigned from, int unsigned last);
    zs_irq_cycle = 0;
    while (ctl.cycle < from) @(posedge ctl.clk);
    while (ctl.irq !== 1'b1 && ctl.cycle <= last) @(posedge ctl.clk);
    if (ctl.irq === 1'b1) zs_irq_cycle = ctl.cycle;
  endtask

  task automatic zs_irq_bound(int unsigned write_cycle);
    fork
      zs_watch_irq(write_cycle + 1, write_cycle + ZS_END_BOUND);
    join_none
  endtask

  task automatic zs_irq_wait(int unsigned write_cycle);
    while (zs_irq_cycle == 0 && ctl.cycle <= write_cycle + ZS_END_BOUND + 1) @(posedge ctl.clk);
  endtask

  // Poll STATUS until zeroize_busy clears or its sample cycle passes the bound.
  // Return the cycle whose value the last read returned.
  task automatic zs_poll_busy(int unsigned limit, output int unsigned sample, output bit busy);
    logic [31:0] status;
    do begin
      apb.read(REG_STATUS, status);
      sample = ctl.cycle - 1;
      busy = igp_regs::zeroize_busy(status);
    end while (busy && sample <= limit);
  endtask

  // A zeroize in an idle block with no traffic, the length of the zeroize alone
  task automatic zs_reference(string name);
    int unsigned write_cycle;
    int unsigned sample;
    bit busy;
    do_reconstruct({name, ".recon"});
    do_derive({name, ".slot"});
    apb.write(REG_INTR_ENABLE, 32'h1 << INTR_ZEROIZE_DONE);
    zeroize(write_cycle);
    zs_irq_bound(write_cycle);
    zs_poll_busy(write_cycle + ZS_END_BOUND, sample, busy);
    zs_irq_wait(write_cycle);
    $display("[%0d] %s: zeroize without traffic, zeroize_busy clear in cycle %0d, o_irq from zeroize_done in cycle %0d (cycle 0 is %0d, bound %0d)",
             ctl.cycle, name, sample - write_cycle, zs_irq_cycle - write_cycle, write_cycle,
             ZS_END_BOUND);
    zs_end_checks(name, write_cycle, sample, busy);
    zeroize_outcome(name, 0);
    apb.write(REG_INTR_ENABLE, 32'h1 << INTR_RESULT);
  endtask

  // The end of a zeroize within the bound: zeroize_busy clear and zeroize_done set
  task automatic zs_end_checks(string name, int unsigned write_cycle, int unsigned sample, bit busy);
    logic [31:0] data;
    igp_check::require($sformatf("%s: STATUS.zeroize_busy still set in cycle %0d of the zeroize, bound %0d",
                                 name, sample - write_cycle, ZS_END_BOUND), !busy);
    igp_check::require($sformatf("%s: zeroize_busy clear in cycle %0d of the zeroize, before cycle %0d",
                                 name, sample - write_cycle, ZS_END_BOUND),
                       busy || sample - write_cycle >= ZS_END_BOUND);
    igp_check::require($sformatf("%s: o_irq from INTR_STATE.zeroize_done not seen by cycle %0d of the zeroize, bound %0d",
                                 name, ctl.cycle - write_cycle, ZS_END_BOUND),
                       zs_irq_cycle != 0 && zs_irq_cycle - write_cycle <= ZS_END_BOUND);
    igp_check::equal({name, ": cycle of the zeroize in which o_irq rises from zeroize_done"},
                     zs_irq_cycle - write_cycle, ZS_END_BOUND);
    apb.read(REG_INTR_STATE, data);
    igp_check::equal({name, ": INTR_STATE.zeroize_done"}, data[INTR_ZEROIZE_DONE], 1'b1);
  endtask

  // Engine on one port: fetch its slots in turn, each request raised again in the
  // second cycle after the acknowledge, until told to stop
  task automatic zs_engine(int unsigned port, int unsigned slots[$]);
    logic err;
    logic [255:0] key;
    int unsigned latency;
    int unsigned k = 0;
    zs_running++;
    while (!zs_stop) begin
      int unsigned slot = slots[k%slots.size()];
      env.engine[port].fetch(3'(slot), err, key, latency);
      zs_acks.push_back('{cycle: env.engine[port].last_ack_cycle, port: port, slot: slot, err: err,
                          key: key});
      k++;
      @(posedge ctl.clk);
    end
    zs_running--;
  endtask

  // Count the cycles from the second cycle of the traffic in which no engine of the
  // variant holds its request high, until the traffic stops
  task automatic zs_watch_requests(bit ports[NUM_PORTS]);
    zs_quiet_cycles = 0;
    zs_watched = 0;
    @(posedge ctl.clk);
    while (!zs_stop) begin
      bit any = 1'b0;
      @(posedge ctl.clk);
      for (int unsigned p = 0; p < NUM_PORTS; p++) if (ports[p] && env.sl.req[p] === 1'b1) any = 1'b1;
      if (!any) zs_quiet_cycles++;
      zs_watched++;
    end
  endtask

  // Fill the eight slots, start the engines of the variant, zeroize 20 cycles later
  // and keep the traffic going past the bound
  task automatic zs_variant(string prefix);
    int unsigned count = exp.get_int({prefix, ".ports"});
    bit ports[NUM_PORTS];
    int unsigned slots[NUM_PORTS][$];
    int unsigned write_cycle;
    int unsigned sample;
    int unsigned stop_cycle;
    int unsigned end_cycle;
    int unsigned n_before = 0;
    int unsigned n_early = 0;
    int unsigned n_during = 0;
    int unsigned n_after = 0;
    int unsigned n_wrong = 0;
    bit busy;
    bit ended;
    logic slverr;
    string run = {prefix, ".after"};
    foreach (ports[p]) ports[p] = 1'b0;
    for (int unsigned k = 0; k < count; k++) ports[exp.get_int($sformatf("%s.port%0d", prefix, k))] = 1'b1;

    do_reconstruct({prefix, ".recon"});
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      string name = $sformatf("%s.slot%0d", prefix, s);
      do_derive(name);
      slots[exp.get_int({name, ".port"})].push_back(s);
    end
    env.check_vault({prefix, ".full"}, exp.get({prefix, ".full.vault"}));
    igp_check::equal({prefix, ": i_cg_test_en"}, ctl.cg_test_en, 1'b0);
    apb.write(REG_INTR_ENABLE, 32'h1 << INTR_ZEROIZE_DONE);

    // Traffic from cycle c, the first cycle with the requests high
    zs_stop = 1'b0;
    zs_acks.delete();
    zs_first_cycle = ctl.cycle + 1;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (ports[p]) begin
        fork
          automatic int unsigned port = p;
          automatic int unsigned list[$] = slots[p];
          zs_engine(port, list);
        join_none
      end
    end
    fork
      zs_watch_requests(ports);
    join_none
    $display("[%0d] %s: %0d engines fetch their slots from cycle %0d", ctl.cycle, prefix, count,
             zs_first_cycle);

    // The ZEROIZE write's ready cycle is cycle c + 20, the zeroize's cycle 0
    wait_cycle(zs_first_cycle + ZS_ZEROIZE_AT - APB_WRITE_CYCLES);
    zeroize(write_cycle);
    igp_check::equal({prefix, ": ZEROIZE ready cycle after the traffic start"},
                     write_cycle - zs_first_cycle, ZS_ZEROIZE_AT);
    zs_irq_bound(write_cycle);
    zs_poll_busy(write_cycle + ZS_END_BOUND, sample, busy);
    zs_irq_wait(write_cycle);
    $display("[%0d] %s: under traffic, zeroize_busy %s in cycle %0d of the zeroize, o_irq from zeroize_done %s (bound %0d)",
             ctl.cycle, prefix, busy ? "still set" : "clear", sample - write_cycle,
             zs_irq_cycle != 0 ? $sformatf("in cycle %0d", zs_irq_cycle - write_cycle) : "not seen",
             ZS_END_BOUND);
    zs_end_checks(prefix, write_cycle, sample, busy);
    ended = !busy;
    end_cycle = sample;
    if (ended) begin
      env.check_vault({prefix, ": after the zeroize"}, 32'h0);
      apb.read_check({prefix, ": DISCARDED"}, REG_DISCARDED, 32'h0);
    end

    // A command push is accepted once the zeroize has ended, the traffic still running
    apb.write(REG_INTR_ENABLE, 32'h1 << INTR_RESULT);
    apb.write(REG_INTR_STATE, 32'h1 << INTR_ZEROIZE_DONE);
    decode_mark();
    env.use_readout(run);
    env.push(OP_RECONSTRUCT, 3'd0, 4'd0, 4'd0, slverr);
    $display("[%0d] %s: RECONSTRUCT pushed in cycle %0d of the zeroize with the traffic running, PSLVERR %0b",
             ctl.cycle, run, ctl.cycle - write_cycle, slverr);
    igp_check::equal($sformatf("%s: PSLVERR of the push in cycle %0d of the zeroize", run,
                               ctl.cycle - write_cycle), slverr, 1'b0);

    // Stop the traffic 2,000 cycles past the bound
    wait_cycle(write_cycle + ZS_END_BOUND + ZS_TRAFFIC_PAST);
    zs_stop = 1'b1;
    while (zs_running != 0) @(posedge ctl.clk);
    stop_cycle = ctl.cycle;
    $display("[%0d] %s: traffic stopped in cycle %0d of the zeroize, %0d acknowledges, %0d cycles watched, %0d without a request",
             ctl.cycle, prefix, stop_cycle - write_cycle, zs_acks.size(), zs_watched,
             zs_quiet_cycles);
    igp_check::equal({prefix, ": cycles of the traffic with no request high"}, zs_quiet_cycles, 0);

    // A zeroize still running ends after the traffic: note when, so the report tells
    if (!ended) begin
      zs_poll_busy(stop_cycle + 20000, sample, busy);
      $display("[%0d] %s: zeroize_busy %s in cycle %0d of the zeroize, %0d cycles after the traffic stopped",
               ctl.cycle, prefix, busy ? "still set" : "clear", sample - write_cycle,
               sample - stop_cycle);
      if (busy) $fatal(1, "%s: zeroize never ended", prefix);
      end_cycle = sample;
      apb.write(REG_INTR_STATE, 32'h1 << INTR_ZEROIZE_DONE);
      if (slverr !== 1'b0) begin
        env.push(OP_RECONSTRUCT, 3'd0, 4'd0, 4'd0, slverr);
        igp_check::equal({run, ": PSLVERR of the push after the traffic"}, slverr, 1'b0);
      end
    end
    ctl.zeroize_window <= 1'b0;

    // Every acknowledge before cycle 0 carries its slot's key, every one from cycle 2 of
    // the zeroize on is an error with a zero key
    foreach (zs_acks[i]) begin
      zs_ack_t ack = zs_acks[i];
      string slot = $sformatf("%s.slot%0d", prefix, ack.slot);
      bit granted = ack.err === 1'b0 && ack.key === exp.get({slot, ".key"});
      bit refused = ack.err === 1'b1 && ack.key === '0;
      if (ack.cycle < write_cycle) begin
        n_before++;
        if (!granted) begin
          n_wrong++;
          igp_check::require($sformatf("%s: port %0d slot %0d acknowledged in cycle %0d before the zeroize, error %0b",
                                       prefix, ack.port, ack.slot, ack.cycle, ack.err), 1'b0);
        end
      end else if (ack.cycle < write_cycle + ZS_ERROR_FROM) begin
        n_early++;
        if (!granted && !refused) begin
          n_wrong++;
          igp_check::require($sformatf("%s: port %0d slot %0d acknowledged in cycle %0d of the zeroize with error %0b and a key not its own",
                                       prefix, ack.port, ack.slot, ack.cycle - write_cycle, ack.err), 1'b0);
        end
      end else begin
        if (ack.cycle <= end_cycle) n_during++;
        else n_after++;
        if (!refused) begin
          n_wrong++;
          if (n_wrong <= 8)
            igp_check::require($sformatf("%s: port %0d slot %0d acknowledged in cycle %0d of the zeroize with error %0b",
                                         prefix, ack.port, ack.slot, ack.cycle - write_cycle, ack.err), 1'b0);
        end
      end
    end
    $display("[%0d] %s: acknowledges checked: %0d before the zeroize, %0d in its cycles 0 and 1, %0d from its cycle 2 to its end in cycle %0d and %0d after it, all to be errors, %0d wrong",
             ctl.cycle, prefix, n_before, n_early, n_during, end_cycle - write_cycle, n_after, n_wrong);
    igp_check::equal({prefix, ": acknowledges wrong"}, n_wrong, 0);
    igp_check::require({prefix, ": acknowledges before the zeroize"}, n_before > 0);
    igp_check::require({prefix, ": error acknowledges from cycle 2 of the zeroize"}, n_during > 0);
    env.check_alert(prefix, RECOV_SIDELOAD);

    // The reconstruct pushed during the traffic, then a derive and its key
    begin
      logic [31:0] result;
      logic [7:0] status = exp.get({run, ".status"});
      env.wait_result(result);
      igp_check::equal({run, ": result valid"}, result[31], 1'b1);
      igp_check::equal({run, ": result opcode"}, result[11:8], OP_RECONSTRUCT);
      igp_check::equal({run, ": result status"}, result[7:0], status);
      $display("[%0d] %s: status %02h", ctl.cycle, run, result[7:0]);
      check_decode(run);
      env.check_vault(run, exp.get({run, ".vault"}));
    end
    do_derive({run, ".derive"});
    do_sideload({run, ".sideload"});
  endtask
