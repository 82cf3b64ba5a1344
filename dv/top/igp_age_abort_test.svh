// Anti-aging abort tests

  // Off-time and retention of the zeroize and timeout cases. A zeroize wipes the
  // work RAM for longer than the reset value of PWR_OFF, so both are raised above
  // that. A block that drops the off-time then powers the SRAM up inside the
  // retention.
  localparam int unsigned LONG_OFF = 2000;
  localparam int unsigned LONG_RETENTION = 1500;

  // PWR_OFF before the reset cases, so that its reset value can be told apart
  localparam int unsigned RESET_CASE_OFF = 320;

  localparam int unsigned ABORT_DWELL = 3000;
  localparam int unsigned TIMEOUT_DWELL = 500;
  localparam int unsigned ABORT_SETTLE = 16;
  localparam int unsigned ABORT_TIMEOUT = 1000;
  localparam int unsigned TIMEOUT_SLACK = 64;
  localparam logic [31:0] AGE_CTRL_RESET = 32'h0000_0001;
  localparam logic [31:0] STATUS_RESET = 32'h0000_0400;

  // Words whose write on the port starts an abort
  localparam int unsigned ZEROIZE_WORD = 2;
  localparam int unsigned RESET_WORD = 60;
  localparam int unsigned ENROLL_RESET_READOUT = 3;
  localparam int unsigned ENROLL_RESET_WORD = 70;
  localparam int unsigned PUSH_RESET_WORD = 50;
  localparam int unsigned RESET_HOLD = 4;

  // Take the ready cycle of the ZEROIZE write as cycle 0. The PUF request, cs and we
  // are low and the write data zero from this cycle on.
  localparam int unsigned ZEROIZE_STOP_CYCLE = 3;

  localparam int unsigned PUF_WAIT_LIMIT = 400000;

  // First access after the reset cases
  localparam int unsigned ACCESS_AGE_CTRL = 0;
  localparam int unsigned ACCESS_STATUS = 1;
  localparam int unsigned ACCESS_PUSH = 2;

  // PUF port record, refreshed at every clock edge. A power cycle runs from one
  // rise of the request to the next, and every cycle number is the one of the
  // cycle sampled at the edge.
  event puf_sampled;
  int unsigned puf_powerups = 0;
  int unsigned puf_rise_cycle = 0;
  int unsigned puf_fall_cycle = 0;
  int unsigned puf_ack_fall_cycle = 0;
  int unsigned puf_reset_end_cycle = 0;
  int unsigned puf_writes = 0;
  int puf_last_write = -1;
  int unsigned puf_last_write_cycle = 0;
  int unsigned puf_off = PWR_OFF_RESET;
  int unsigned zeroize_ready_cycle = 0;
  int unsigned retention_default = 0;

  // Port activity from ZEROIZE_STOP_CYCLE of a watched zeroize on
  bit zeroize_watch = 1'b0;
  bit zeroize_seen = 1'b0;
  int unsigned zeroize_active_cycles = 0;
  int unsigned zeroize_first_active = 0;

  // Note the power cycles, the writes and the acknowledge at the PUF port and the
  // ready cycle of every ZEROIZE write, and check that reset restarts the off-time
  task automatic watch_puf();
    virtual igp_puf_if vif = env.puf.vif;
    virtual igp_apb_if bus = apb.vif;
    logic request_before = 1'b0;
    logic ack_before = 1'b0;
    bit in_reset = 1'b1;
    int unsigned cycle;
    forever begin
      @(posedge ctl.clk);
      cycle = ctl.cycle;
      if (ctl.rst_n !== 1'b1) begin
        in_reset = 1'b1;
        puf_off = PWR_OFF_RESET;
      end else if (in_reset) begin
        in_reset = 1'b0;
        puf_reset_end_cycle = cycle;
      end
      if (bus.psel === 1'b1 && bus.penable === 1'b1 && bus.pready === 1'b1 &&
          bus.pwrite === 1'b1 && bus.paddr == REG_ZEROIZE) begin
        zeroize_ready_cycle = cycle;
        zeroize_seen = 1'b1;
      end

      // Count the cycles of a watched zeroize in which the PUF port is not yet quiet
      if (zeroize_watch && zeroize_seen && cycle >= zeroize_ready_cycle + ZEROIZE_STOP_CYCLE &&
          (vif.pwr_req !== 1'b0 || vif.cs !== 1'b0 || vif.we !== 1'b0 || vif.wdata !== '0)) begin
        if (zeroize_active_cycles == 0) zeroize_first_active = cycle;
        zeroize_active_cycles++;
      end
      if (vif.cs === 1'b1 && vif.we === 1'b1) begin
        puf_last_write = int'(vif.addr);
        puf_last_write_cycle = cycle;
        puf_writes++;
      end

      // A rise lies PWR_OFF cycles after the last fall of the acknowledge and after reset
      if (vif.pwr_req === 1'b1 && request_before !== 1'b1) begin
        int unsigned off_start = (puf_ack_fall_cycle > puf_reset_end_cycle) ?
            puf_ack_fall_cycle : puf_reset_end_cycle;
        igp_check::require($sformatf("PUF request rose %0d cycles after the acknowledge fell or reset ended, PWR_OFF is %0d",
                                     cycle - off_start, puf_off), cycle - off_start >= puf_off);
        puf_powerups++;
        puf_rise_cycle = cycle;
        puf_writes = 0;
        puf_last_write = -1;
      end
      if (vif.pwr_req !== 1'b1 && request_before === 1'b1) puf_fall_cycle = cycle;
      if (vif.pwr_ack !== 1'b1 && ack_before === 1'b1) puf_ack_fall_cycle = cycle;
      request_before = vif.pwr_req;
      ack_before = vif.pwr_ack;
      ->puf_sampled;
    end
  endtask

  // Wait until the port shows the write of a word in a given power cycle
  task automatic wait_puf_write(string what, int unsigned powerup, int unsigned word);
    int unsigned start = ctl.cycle;
    while (!(puf_powerups == powerup && puf_last_write >= int'(word))) begin
      @(puf_sampled);
      if (puf_powerups > powerup)
        $fatal(1, "%s: power cycle %0d ended before the write of word %0d", what, powerup, word);
      if (ctl.cycle - start > PUF_WAIT_LIMIT) $fatal(1, "%s: write of word %0d never seen", what, word);
    end
    $display("[%0d] %s: word %0d written in power cycle %0d, %0d cycles after the request rose",
             ctl.cycle, what, puf_last_write, powerup, puf_last_write_cycle - puf_rise_cycle);
  endtask

  // Write the timing registers and the SRAM retention, then let the off-time in
  // force pass, so that no power-up meets a PWR_OFF written during its off-time
  task automatic set_timing(int unsigned off, int unsigned retention);
    env.configure(ABORT_SETTLE, off, ABORT_TIMEOUT);
    puf_off = off;
    env.puf.retention_cycles = retention;
    wait_cycle(puf_ack_fall_cycle + off + 8);
    $display("[%0d] PWR_OFF %0d, SRAM retention %0d cycles", ctl.cycle, off, retention);
  endtask

  task automatic set_dwell(int unsigned dwell);
    logic slverr;
    env.wait_idle();
    env.write_age(1'b1, dwell, slverr);
    igp_check::equal($sformatf("PSLVERR of the AGE_CTRL write with dwell %0d", dwell), slverr,
                     1'b0);
    apb.read_check("AGE_CTRL after the write", REG_AGE_CTRL, {16'(dwell), 15'h0, 1'b1});
  endtask

  // Reconstruct, then derive a key from the root and fetch it on its port
  // Cycle of the last entropy word of the last reconstruct, before its derive draws
  int unsigned reconstruct_ready_cycle = 0;

  task automatic checked_reconstruct(string name);
    do_reconstruct(name);
    reconstruct_ready_cycle = env.ent.last_cycle;
    do_derive({name, ".derive"});
    do_sideload({name, ".sideload"});
    env.puf.check_balance(name);
  endtask

  // Every cycle from the abort on: the request and the writes stop, and the abort
  // fell where it was meant to
  task automatic check_abort_point(string what, int unsigned stop_limit, bit all_written);
    $display("[%0d] %s: %0d words written, request fell in cycle %0d, last write in cycle %0d",
             ctl.cycle, what, puf_writes, puf_fall_cycle, puf_last_write_cycle);
    igp_check::require($sformatf("%s: request fell in cycle %0d, limit %0d", what, puf_fall_cycle,
                                 stop_limit), puf_fall_cycle <= stop_limit);
    igp_check::require($sformatf("%s: last write in cycle %0d, request fell in %0d", what,
                                 puf_last_write_cycle, puf_fall_cycle),
                       puf_last_write_cycle < puf_fall_cycle);
    if (all_written) igp_check::equal({what, ": words written before the abort"}, puf_writes,
                                      SPEC_PUF_WORDS);
    else
      igp_check::require($sformatf("%s: %0d words written before the abort", what, puf_writes),
                         puf_writes > 0 && puf_writes < SPEC_PUF_WORDS);
  endtask

  // From cycle ZEROIZE_STOP_CYCLE of the zeroize to the end of its outcome checks the
  // request, cs and we stayed low and the write data zero
  task automatic check_zeroize_stop(string what);
    igp_check::require({what, ": ready cycle of the ZEROIZE write seen"}, zeroize_seen);
    $display("[%0d] %s: PUF port watched for %0d cycles from cycle %0d of the zeroize, active in %0d, first in cycle %0d",
             ctl.cycle, what, ctl.cycle - zeroize_ready_cycle - ZEROIZE_STOP_CYCLE,
             ZEROIZE_STOP_CYCLE, zeroize_active_cycles,
             zeroize_active_cycles > 0 ? zeroize_first_active - zeroize_ready_cycle : 0);
    igp_check::equal($sformatf("%s: cycles with the PUF port active from cycle %0d of the zeroize",
                               what, ZEROIZE_STOP_CYCLE), zeroize_active_cycles, 0);
  endtask

  // The command after an abort drew its last entropy word, just before its power-up,
  // inside the retention, so it passed only because the block kept the off-time
  task automatic check_inside_retention(string what, int unsigned ack_fall,
                                        int unsigned retained_before);
    int unsigned ready = reconstruct_ready_cycle - ack_fall;
    igp_check::equal({what, ": power-ups inside the retention"},
                     env.puf.retained_powerups - retained_before, 0);
    $display("[%0d] %s: ready to power up %0d cycles and powered up %0d cycles after the acknowledge fell, retention %0d, PWR_OFF %0d",
             ctl.cycle, what, ready, puf_rise_cycle - ack_fall, env.puf.retention_cycles, puf_off);
    igp_check::require($sformatf("%s: ready %0d cycles after the acknowledge fell, past the retention",
                                 what, ready), ready < env.puf.retention_cycles);
  endtask

  // Anti-aging readouts cut short by zeroize, reset and a falling-acknowledge timeout

  task test_age_abort();
    logic [31:0] base;
    retention_default = env.puf.retention_cycles;
    fork
      watch_puf();
    join_none
    env.wait_wipe();
    apb.read_check("AGE_CTRL after reset", REG_AGE_CTRL, AGE_CTRL_RESET);
    igp_check::require($sformatf("SRAM retention %0d below the reset value of PWR_OFF",
                                 retention_default), retention_default < PWR_OFF_RESET);
    set_timing(PWR_OFF_RESET, retention_default);
    use_device(0);

    // The record at NVM_BASE and at its reset value
    base = env.nvm_base;
    env.nvm_base = 32'h0;
    load_record("nvm");
    env.nvm_base = base;
    load_record("nvm");

    checked_reconstruct("ref");
    abort_ack_timeout();
    abort_zeroize("zw", 1'b0);
    abort_zeroize("zd", 1'b1);
    abort_reset("rw", 1'b0, 1, RESET_WORD, ACCESS_AGE_CTRL);
    abort_reset("re", 1'b1, ENROLL_RESET_READOUT, ENROLL_RESET_WORD, ACCESS_STATUS);
    abort_reset("rp", 1'b0, 1, PUSH_RESET_WORD, ACCESS_PUSH);
    abort_reset_off();
    $display("[%0d] age_abort: %0d power-ups, %0d of them inside the retention", ctl.cycle,
             puf_powerups, env.puf.retained_powerups);
    igp_check::equal("age_abort: power-ups inside the retention", env.puf.retained_powerups, 0);
  endtask

  // The acknowledge stays high past PWR_TIMEOUT after a dwell. ERR_POWER, then the
  // next reconstruct waits the off-time from the late fall.
  task automatic abort_ack_timeout();
    int unsigned waited;
    int unsigned powerup;
    int unsigned ack_fall;
    int unsigned retained;
    set_timing(LONG_OFF, LONG_RETENTION);
    set_dwell(TIMEOUT_DWELL);
    env.puf.ack_hold = 1'b1;
    powerup = puf_powerups + 1;
    do_reconstruct("at.run");
    igp_check::equal("at.run: power cycles", puf_powerups, powerup);
    igp_check::equal("at.run: words written", puf_writes, SPEC_PUF_WORDS);
    waited = env.result_cycle - puf_fall_cycle;
    $display("[%0d] at.run: failed %0d cycles after the request fell, PWR_TIMEOUT %0d", ctl.cycle,
             waited, ABORT_TIMEOUT);
    igp_check::require($sformatf("at.run: failed %0d cycles after the request fell", waited),
                       waited >= ABORT_TIMEOUT && waited <= ABORT_TIMEOUT + TIMEOUT_SLACK);
    igp_check::equal("at.run: acknowledge still high", env.puf.vif.pwr_ack, 1'b1);
    check_alert_irq("at.run", RECOV_POWER);

    // Let the acknowledge fall and push at once
    env.puf.ack_hold = 1'b0;
    while (env.puf.vif.pwr_ack !== 1'b0) @(posedge ctl.clk);
    @(puf_sampled);
    ack_fall = puf_ack_fall_cycle;
    env.puf.check_balance("at.run");
    retained = env.puf.retained_powerups;
    checked_reconstruct("at.after");
    check_inside_retention("at.after", ack_fall, retained);
  endtask

  // Zeroize in the write phase or, once word 175 is written, in the dwell
  task automatic abort_zeroize(string prefix, bit in_dwell);
    string run = {prefix, ".run"};
    string after = {prefix, ".after"};
    int unsigned powerup;
    int unsigned write_cycle;
    int unsigned ack_fall;
    int unsigned retained;
    set_timing(LONG_OFF, LONG_RETENTION);
    set_dwell(in_dwell ? ABORT_DWELL : 0);
    env.use_readout(run);
    powerup = puf_powerups + 1;
    push_check(run, OP_RECONSTRUCT, 3'd0, 4'd0, 4'd0, 1'b0);
    wait_puf_write(run, powerup, in_dwell ? SPEC_PUF_WORDS - 1 : ZEROIZE_WORD);

    // Watch the port from the zeroize until its outcome is checked
    zeroize_seen = 1'b0;
    zeroize_active_cycles = 0;
    zeroize_watch = 1'b1;
    zeroize(write_cycle);
    @(puf_sampled);
    $display("[%0d] %s: zeroize written in cycle %0d, %s", ctl.cycle, run, zeroize_ready_cycle,
             in_dwell ? "in the dwell" : "in the write phase");
    zeroize_outcome(run, 1);
    zeroize_watch = 1'b0;
    check_zeroize_stop(run);
    check_abort_point(run, zeroize_ready_cycle + ZEROIZE_STOP_CYCLE, in_dwell);
    igp_check::equal({run, ": power cycles"}, puf_powerups, powerup);
    env.puf.clear_balance();

    ack_fall = puf_ack_fall_cycle;
    retained = env.puf.retained_powerups;
    checked_reconstruct(after);
    check_inside_retention(after, ack_fall, retained);
  endtask

  // Reset in the writes of a readout, one access in the first cycle after it, and
  // the next command
  task automatic abort_reset(string prefix, bit enroll, int unsigned readout, int unsigned word,
                           int unsigned access);
    string run = {prefix, ".run"};
    string after = {prefix, ".after"};
    int unsigned powerup;
    int unsigned entropy_before;
    logic [31:0] result;
    set_timing(RESET_CASE_OFF, retention_default);
    set_dwell(TIMEOUT_DWELL);
    env.use_readout(run);
    powerup = puf_powerups + readout;
    push_check(run, enroll ? OP_ENROLL : OP_RECONSTRUCT, 3'd0, 4'd0, 4'd0, 1'b0);
    wait_puf_write(run, powerup, word);
    reset_release(RESET_HOLD);

    case (access)
      ACCESS_AGE_CTRL:
      apb.read_check({run, ": AGE_CTRL in the first cycle after reset"}, REG_AGE_CTRL,
                     AGE_CTRL_RESET);
      ACCESS_STATUS:
      apb.read_check({run, ": STATUS in the first cycle after reset"}, REG_STATUS, STATUS_RESET);
      default: begin
        env.use_readout(after);
        entropy_before = env.ent.delivered;
        push_check({after, ": push in the first cycle after reset"}, OP_RECONSTRUCT, 3'd0, 4'd0,
                   4'd0, 1'b0);
      end
    endcase
    $display("[%0d] %s: reset in %s readout %0d", ctl.cycle, run, enroll ? "enroll" : "reconstruct",
             readout);
    check_abort_point(run, ctl.reset_cycle + 1, 1'b0);
    igp_check::equal({run, ": power cycles"}, puf_powerups, powerup);
    env.puf.clear_balance();

    if (access == ACCESS_PUSH) begin
      // The pushed reconstruct runs after the wipe with the reset values
      apb.write(REG_INTR_ENABLE, 32'h1 << INTR_RESULT);
      env.wait_result(result);
      igp_check::equal({after, ": result opcode"}, result[11:8], OP_RECONSTRUCT);
      igp_check::equal({after, ": result status"}, result[7:0], exp.get({after, ".status"}));
      igp_check::equal({after, ": entropy words"}, env.ent.delivered - entropy_before, DRAW_WORDS);
      env.check_vault(after, exp.get({after, ".vault"}));
      $display("[%0d] %s: status %02h", ctl.cycle, after, result[7:0]);
      env.configure(ABORT_SETTLE, PWR_OFF_RESET, ABORT_TIMEOUT);
      do_derive({after, ".derive"});
      do_sideload({after, ".sideload"});
      env.puf.check_balance(after);
    end else begin
      env.wait_wipe();
      apb.read_check({run, ": AGE_CTRL after reset"}, REG_AGE_CTRL, AGE_CTRL_RESET);
      apb.read_check({run, ": PWR_OFF after reset"}, REG_PWR_OFF, 32'(PWR_OFF_RESET));
      apb.read_check({run, ": NVM_BASE after reset"}, REG_NVM_BASE, 32'h0);
      apb.read_check({run, ": VAULT_STATUS after reset"}, REG_VAULT_STATUS, 32'h0);
      env.configure(ABORT_SETTLE, PWR_OFF_RESET, ABORT_TIMEOUT);
      checked_reconstruct(after);
    end
    $display("[%0d] %s: request rose %0d cycles after reset, PWR_OFF %0d", ctl.cycle, after,
             puf_rise_cycle - puf_reset_end_cycle, puf_off);
  endtask

  // Reset in the writes of a reconstruct with a long retention, PWR_OFF raised in the
  // first cycle after reset and a reconstruct pushed at once. The off-time restarts at
  // reset and the rise is held to the written PWR_OFF, not to its reset value.
  task automatic abort_reset_off();
    string run = "ro.run";
    string after = "ro.after";
    int unsigned powerup;
    int unsigned entropy_before;
    int unsigned ack_fall;
    int unsigned retained;
    logic [31:0] result;
    set_timing(LONG_OFF, LONG_RETENTION);
    set_dwell(TIMEOUT_DWELL);
    env.use_readout(run);
    powerup = puf_powerups + 1;
    push_check(run, OP_RECONSTRUCT, 3'd0, 4'd0, 4'd0, 1'b0);
    wait_puf_write(run, powerup, RESET_WORD);
    reset_release(RESET_HOLD);

    // Raise PWR_OFF in the first cycle after reset, then push at once
    apb.write(REG_PWR_OFF, 32'(LONG_OFF));
    env.puf.off = LONG_OFF;
    puf_off = LONG_OFF;
    env.use_readout(after);
    entropy_before = env.ent.delivered;
    retained = env.puf.retained_powerups;
    push_check({after, ": push after the PWR_OFF write"}, OP_RECONSTRUCT, 3'd0, 4'd0, 4'd0, 1'b0);
    $display("[%0d] %s: reset in reconstruct readout 1, PWR_OFF %0d written and reconstruct pushed",
             ctl.cycle, run, LONG_OFF);
    check_abort_point(run, ctl.reset_cycle + 1, 1'b0);
    igp_check::equal({run, ": power cycles"}, puf_powerups, powerup);
    env.puf.clear_balance();

    // Note the fall of the acknowledge that the reset brought
    while (env.puf.vif.pwr_ack !== 1'b0) @(posedge ctl.clk);
    @(puf_sampled);
    ack_fall = puf_ack_fall_cycle;
    igp_check::require($sformatf("%s: acknowledge fell in cycle %0d, request in cycle %0d", run,
                                 ack_fall, puf_fall_cycle), ack_fall > puf_fall_cycle);

    apb.write(REG_INTR_ENABLE, 32'h1 << INTR_RESULT);
    env.wait_result(result);
    igp_check::equal({after, ": result opcode"}, result[11:8], OP_RECONSTRUCT);
    igp_check::equal({after, ": result status"}, result[7:0], exp.get({after, ".status"}));
    igp_check::equal({after, ": entropy words"}, env.ent.delivered - entropy_before, DRAW_WORDS);
    env.check_vault(after, exp.get({after, ".vault"}));
    reconstruct_ready_cycle = env.ent.last_cycle;
    apb.read_check({after, ": PWR_OFF after the write"}, REG_PWR_OFF, 32'(LONG_OFF));
    $display("[%0d] %s: status %02h", ctl.cycle, after, result[7:0]);

    // One power-up since the reset, no earlier than PWR_OFF after the acknowledge fell
    igp_check::equal({after, ": power cycles after reset"}, puf_powerups, powerup + 1);
    $display("[%0d] %s: request rose %0d cycles after the acknowledge fell and %0d after reset ended, PWR_OFF %0d",
             ctl.cycle, after, puf_rise_cycle - ack_fall, puf_rise_cycle - puf_reset_end_cycle,
             LONG_OFF);
    igp_check::require($sformatf("%s: request rose %0d cycles after the acknowledge fell, PWR_OFF %0d",
                                 after, puf_rise_cycle - ack_fall, LONG_OFF),
                       puf_rise_cycle - ack_fall >= LONG_OFF);
    check_inside_retention(after, ack_fall, retained);

    do_derive({after, ".derive"});
    do_sideload({after, ".sideload"});
    env.puf.check_balance(after);
  endtask
