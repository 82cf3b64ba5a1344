// One-cycle reset tests

  localparam int unsigned MID_OFF = 2000;
  localparam int unsigned MID_RETENTION = 1500;
  localparam int unsigned MID_DWELL = 3000;
  localparam int unsigned MID_DWELL_CYCLES = 1000;
  localparam int unsigned MID_READ_WORD = 60;
  localparam int unsigned MID_WRITE_READOUT = 2;
  localparam int unsigned MID_WRITE_WORD = 100;
  localparam int unsigned MID_GATE_MEASURE = 70;
  localparam int unsigned MID_GATE_CYCLES = 300;
  localparam int unsigned MID_READ_MEASURE = 130;
  localparam int unsigned MID_READ_PAIR = 9;
  localparam int unsigned MID_WAIT_LIMIT = 400000;

  // SRAM readout phase whose cycle the reset edge ends
  typedef enum int unsigned {
    MID_READ,
    MID_WRITE,
    MID_DWELL_PHASE
  } mid_phase_e;

  // Outputs seen in the first cycle after the reset edge that are not quiet
  int unsigned mid_loud = 0;

  // Drop i_rst_n at a falling edge, so that exactly one rising edge samples it low and
  // the cycle seen at the port is the one that edge ends. Return at that edge, leaving
  // the next cycle free for an APB access. No access may run in the half cycle with
  // i_rst_n low, because o_pready follows it without a register.
  task automatic reset_one_edge();
    ctl.rst_n <= 1'b0;
    @(posedge ctl.clk);
    ctl.rst_n <= 1'b1;
    fork
      check_quiet_after_reset();
    join_none
  endtask

  // Check every output that reset must hold quiet, in the first cycle after the edge
  task automatic check_quiet_after_reset();
    int unsigned loud = 0;
    @(negedge ctl.clk);
    if (env.puf.vif.pwr_req !== 1'b0 || env.puf.vif.cs !== 1'b0 || env.puf.vif.we !== 1'b0 ||
        env.puf.vif.wdata !== '0)
      loud++;
    if (env.ro.vif.pwr_req !== 1'b0 || env.ro.vif.run !== 1'b0 || env.ro.vif.cs !== 1'b0 ||
        env.ro.vif.group !== '0 || env.ro.vif.pair !== '0)
      loud++;
    if (env.ent.vif.req !== 1'b0 || env.nvm.vif.htrans !== HTRANS_IDLE) loud++;
    for (int unsigned p = 0; p < NUM_PORTS; p++)
      if (env.sl.ack[p] !== 1'b0 || env.sl.err[p] !== 1'b0 || env.sl.key[p] !== '0) loud++;
    if (ctl.irq !== 1'b0 || ctl.alert_fatal !== 1'b0 || ctl.alert_recov !== 1'b0) loud++;
    if (loud > 0)
      $display("[%0d] %0d port groups active in the first cycle after the reset edge", ctl.cycle,
               loud);
    mid_loud += loud;
  endtask

  // The reconstruct pushed after reset waits alone in the queue for the wipe
  task automatic check_queued(string what);
    logic [31:0] data;
    apb.read(REG_STATUS, data);
    igp_check::equal({what, ": STATUS after the push"}, data, STATUS_RESET | (32'h1 << 1));
  endtask

  // Wait for the cycle of a readout in which the reset edge must fall
  task automatic wait_puf_phase(string what, int unsigned powerup, mid_phase_e phase,
                                int unsigned word);
    virtual igp_puf_if vif = env.puf.vif;
    int unsigned start = ctl.cycle;
    bit found = 1'b0;
    while (!found) begin
      @(negedge ctl.clk);
      if (puf_powerups > powerup) $fatal(1, "%s: power cycle %0d ended early", what, powerup);
      if (ctl.cycle - start > MID_WAIT_LIMIT) $fatal(1, "%s: reset point never reached", what);
      if (puf_powerups == powerup && vif.pwr_req === 1'b1) begin
        case (phase)
          MID_READ: found = vif.cs === 1'b1 && vif.we === 1'b0 && vif.addr == 8'(word);
          MID_WRITE: found = vif.cs === 1'b1 && vif.we === 1'b1 && vif.addr == 8'(word);
          default:
          found = puf_last_write == PUF_WORDS - 1 && vif.cs === 1'b0 &&
              ctl.cycle >= puf_last_write_cycle + MID_DWELL_CYCLES;
        endcase
      end
    end
    $display("[%0d] %s: reset edge ends a cycle with request %b, cs %b, we %b, word %0d, %0d cycles after the request rose",
             ctl.cycle, what, vif.pwr_req, vif.cs, vif.we, vif.addr, ctl.cycle - puf_rise_cycle);
  endtask

  // Reset in the reads, writes and dwell of SRAM readouts

  task test_reset_mid();
    retention_default = env.puf.retention_cycles;
    fork
      watch_puf();
    join_none
    env.wait_wipe();
    env.nvm_base = 32'h0;
    set_timing(MID_OFF, MID_RETENTION);
    use_device(0);
    load_record("nvm");
    checked_reconstruct("ref");

    mid_reset_puf("rr", 1'b0, 1, MID_READ, MID_READ_WORD, 0);
    mid_reset_puf("rw", 1'b1, MID_WRITE_READOUT, MID_WRITE, MID_WRITE_WORD, 0);
    mid_reset_puf("rd", 1'b0, 1, MID_DWELL_PHASE, 0, MID_DWELL);

    $display("[%0d] reset_mid: %0d power-ups, %0d inside the retention, %0d port groups active after a reset edge",
             ctl.cycle, puf_powerups, env.puf.retained_powerups, mid_loud);
    igp_check::equal("reset_mid: power-ups inside the retention", env.puf.retained_powerups, 0);
    igp_check::equal("reset_mid: port groups active after a reset edge", mid_loud, 0);
  endtask

  task automatic mid_reset_puf(string prefix, bit enroll, int unsigned readout,
                               mid_phase_e phase, int unsigned word, int unsigned dwell);
    string run = {prefix, ".run"};
    string after = {prefix, ".after"};
    int unsigned powerup;
    int unsigned entropy_before;
    int unsigned ack_fall;
    int unsigned retained;
    logic [31:0] result;
    set_timing(MID_OFF, MID_RETENTION);
    set_dwell(dwell);
    env.use_readout(run);
    powerup = puf_powerups + readout;
    push_check(run, enroll ? OP_ENROLL : OP_RECONSTRUCT, 3'd0, 4'd0, 4'd0, 1'b0);
    wait_puf_phase(run, powerup, phase, word);
    reset_one_edge();

    // Raise PWR_OFF in the first cycle after reset, then push at once
    apb.write(REG_PWR_OFF, 32'(MID_OFF));
    env.puf.off = MID_OFF;
    puf_off = MID_OFF;
    env.use_readout(after);
    entropy_before = env.ent.delivered;
    retained = env.puf.retained_powerups;
    push_check({after, ": push after the PWR_OFF write"}, OP_RECONSTRUCT, 3'd0, 4'd0, 4'd0, 1'b0);
    check_queued(after);
    $display("[%0d] %s: one-cycle reset in cycle %0d, PWR_OFF %0d written and reconstruct pushed",
             ctl.cycle, run, ctl.reset_cycle, MID_OFF);
    igp_check::equal({run, ": reset edges"}, puf_reset_end_cycle - ctl.reset_cycle, 1);
    check_abort_point(run, ctl.reset_cycle + 1, phase == MID_DWELL_PHASE);
    igp_check::equal({run, ": power cycles"}, puf_powerups, powerup);
    env.puf.clear_balance();

    // Note the fall of the acknowledge that the reset brought
    while (env.puf.vif.pwr_ack !== 1'b0) @(posedge ctl.clk);
    @(puf_sampled);
    ack_fall = puf_ack_fall_cycle;
    igp_check::require($sformatf("%s: acknowledge fell in cycle %0d, request in cycle %0d", run,
                                 ack_fall, puf_fall_cycle), ack_fall > puf_fall_cycle);

    // The pushed reconstruct loads the model's root after the off-time
    apb.write(REG_INTR_ENABLE, 32'h1 << INTR_RESULT);
    env.wait_result(result);
    igp_check::equal({after, ": result opcode"}, result[11:8], OP_RECONSTRUCT);
    igp_check::equal({after, ": result status"}, result[7:0], exp.get({after, ".status"}));
    igp_check::equal({after, ": entropy words"}, env.ent.delivered - entropy_before, DRAW_WORDS);
    env.check_vault(after, exp.get({after, ".vault"}));
    apb.read_check({after, ": PWR_OFF after the write"}, REG_PWR_OFF, 32'(MID_OFF));
    apb.read_check({after, ": AGE_CTRL after reset"}, REG_AGE_CTRL, AGE_CTRL_RESET);
    $display("[%0d] %s: status %02h, request rose %0d cycles after the acknowledge fell", ctl.cycle,
             after, result[7:0], puf_rise_cycle - ack_fall);
    igp_check::equal({after, ": power cycles after reset"}, puf_powerups, powerup + 1);
    igp_check::require($sformatf("%s: request rose %0d cycles after the acknowledge fell, PWR_OFF %0d",
                                 after, puf_rise_cycle - ack_fall, MID_OFF),
                       puf_rise_cycle - ack_fall >= MID_OFF);
    check_inside_retention(after, ack_fall, retained);
    do_derive({after, ".derive"});
    do_sideload({after, ".sideload"});
    env.puf.check_balance(after);
  endtask

  // Reset in a gate and in the count reads of RO reconstructs

  task test_ro_reset_mid();
    env.command_limit = RO_COMMAND_LIMIT;
    fork
      watch_ro();
    join_none
    env.wait_wipe();
    env.nvm_base = 32'h0;
    ro_timing(RO_LONG_OFF);
    use_ro_device(0);
    load_record("nvm");
    env.select_source(1'b1, RO_GATE_MIN);
    ro_checked("ref");

    mid_reset_ro("rg", MID_GATE_MEASURE, MID_GATE_CYCLES, -1);
    mid_reset_ro("rc", MID_READ_MEASURE, 0, MID_READ_PAIR);

    $display("[%0d] ro_reset_mid: %0d RO power-ups, %0d port groups active after a reset edge",
             ctl.cycle, ro_rises, mid_loud);
    igp_check::equal("ro_reset_mid: port groups active after a reset edge", mid_loud, 0);
  endtask

  task automatic mid_reset_ro(string prefix, int unsigned measure, int unsigned gate_cycles,
                              int pair);
    virtual igp_ro_if vif = env.ro.vif;
    string run = {prefix, ".run"};
    string after = {prefix, ".after"};
    int unsigned gates;
    int unsigned reset_active = ro_reset_active;
    int unsigned rises;
    int unsigned entropy_index;
    int unsigned ready;
    int unsigned off_start;
    int unsigned start;
    logic [31:0] ctrl = exp.get("reset.ctrl");
    logic slverr;
    bit found = 1'b0;
    ro_timing(RO_LONG_OFF);
    env.select_source(1'b1, RO_GATE_MIN);
    gates = ro_gates + measure + 1;
    ro_start(run, OP_RECONSTRUCT);

    // Wait for a gate cycle or for the read of a pair
    start = ctl.cycle;
    while (!found) begin
      @(negedge ctl.clk);
      if (ro_gates > gates) $fatal(1, "%s: measurement %0d ended early", run, measure);
      if (ctl.cycle - start > RO_WAIT_LIMIT) $fatal(1, "%s: reset point never reached", run);
      if (ro_gates == gates) begin
        if (pair < 0) found = vif.run === 1'b1 && ro_gate_cycles >= gate_cycles;
        else found = vif.cs === 1'b1 && vif.pair == 5'(pair);
      end
    end
    $display("[%0d] %s: reset edge ends a cycle with gate %b, read %b, group %0d, pair %0d",
             ctl.cycle, run, vif.run, vif.cs, vif.group, vif.pair);
    reset_one_edge();

    // Select the RO source in the first cycle after reset, then raise PWR_OFF and push
    ctrl[11:8] = 4'(RO_GATE_MIN);
    ctrl[0] = 1'b1;
    env.write_ro(REG_RO_CTRL, ctrl, slverr);
    igp_check::equal({run, ": PSLVERR of RO_CTRL in the first cycle after reset"}, slverr, 1'b0);
    apb.write(REG_PWR_OFF, 32'(RO_LONG_OFF));
    env.ro.off = RO_LONG_OFF;
    ro_off = RO_LONG_OFF;
    rises = ro_rises;
    entropy_index = ro_entropy_cycle.size();
    ro_start(after, OP_RECONSTRUCT);
    check_queued(after);
    $display("[%0d] %s: one-cycle reset in cycle %0d, RO_CTRL %08h and PWR_OFF %0d written, reconstruct pushed",
             ctl.cycle, run, ctl.reset_cycle, ctrl, RO_LONG_OFF);
    igp_check::equal({run, ": reset edges"}, ro_reset_end_cycle - ro_reset_start_cycle, 1);
    igp_check::equal({run, ": cycles with the RO port active after the reset edge"},
                     ro_reset_active, reset_active);
    igp_check::require($sformatf("%s: RO request fell in cycle %0d, reset in cycle %0d", run,
                                 ro_fall_cycle, ro_reset_start_cycle),
                       ro_fall_cycle == ro_reset_start_cycle + 1);
    igp_check::equal({run, ": PUF SRAM power-ups"}, env.puf.powerups, cmd_puf_powerups);

    // Note the fall of the acknowledge that the reset brought
    while (vif.pwr_ack !== 1'b0) @(posedge ctl.clk);
    @(ro_sampled);
    off_start = ro_ack_fall_cycle > ro_reset_end_cycle ? ro_ack_fall_cycle : ro_reset_end_cycle;

    // The pushed reconstruct loads the model's root after the off-time
    apb.write(REG_INTR_ENABLE, 32'h1 << INTR_RESULT);
    ro_finish(after, OP_RECONSTRUCT);
    igp_check::equal({after, ": RO power-ups"}, ro_rises, rises + 1);
    ready = ro_entropy_cycle[entropy_index+DRAW_WORDS-1];
    $display("[%0d] %s: ready %0d cycles and RO request rose %0d cycles after the acknowledge fell, PWR_OFF %0d",
             ctl.cycle, after, ready - off_start, ro_rise_cycle - off_start, RO_LONG_OFF);
    igp_check::require($sformatf("%s: RO request rose %0d cycles after the acknowledge fell", after,
                                 ro_rise_cycle - off_start), ro_rise_cycle - off_start >= RO_LONG_OFF);
    igp_check::require($sformatf("%s: ready %0d cycles after the acknowledge fell, after the off-time",
                                 after, ready - off_start), ready - off_start < RO_LONG_OFF);
    do_derive({after, ".derive"});
    do_sideload({after, ".sideload"});
  endtask
