// Decoder pair and window check tests

  // Pair registers that the testbench flips
  localparam int unsigned TARGET_CHOSEN_A = 1;
  localparam int unsigned TARGET_CHOSEN_B = 2;
  localparam int unsigned TARGET_PASS_B = 3;
  localparam int unsigned TARGET_FAIL_B = 4;
  localparam int unsigned TARGET_RX_B = 5;
  localparam int unsigned TARGET_COUNT_A = 6;
  localparam int unsigned TARGET_COUNT_B = 7;
  localparam int unsigned TARGET_GMD_OUT_FIRST = 8;
  localparam int unsigned TARGET_GMD_OUT_LAST = 9;
  localparam int unsigned TARGET_RM_OUT_FIRST = 10;
  localparam int unsigned TARGET_RM_OUT_LAST = 11;
  localparam int unsigned TARGET_FLAG = 12;
  localparam int unsigned TARGET_SYMBOL = 13;
  localparam logic [31:0] TOP_BIT = 32'hffff_ffff;

  // Triggers of a pair flip: at once, at a feed transfer or at a candidate read
  localparam int unsigned TRIGGER_NOW = 0;
  localparam int unsigned TRIGGER_FEED = 1;
  localparam int unsigned TRIGGER_READ = 2;

  // Done nets of the window and its decision codes
  localparam int unsigned DONE_ENC = 1;
  localparam int unsigned DONE_GMD = 2;
  localparam int unsigned DONE_HLP = 3;
  localparam int unsigned DONE_KC = 4;
  localparam int unsigned DONE_PASS = 5;
  localparam int unsigned DONE_LEVEL = 6;
  localparam int unsigned CODE_MATCH = 1;
  localparam int unsigned CODE_FAULT = 2;
  localparam int unsigned CODE_SCHEDULE = 3;
  localparam int unsigned WINDOW_STAGES = 7;
  localparam int unsigned WINDOW_KDF = 5;

  // Requests that arm a fault or disarm it
  localparam int unsigned FAULT_PAIR_FLIP = 40;
  localparam int unsigned FAULT_DONE_ARM = 41;
  localparam int unsigned FAULT_STATUS_FLIP = 42;
  localparam int unsigned FAULT_CODE_ARM = 43;
  localparam int unsigned FAULT_DISARM = 44;
  localparam int unsigned FAULT_CHECKS_ON = 45;

  localparam logic [31:0] CAUSE_LOCKSTEP = 32'h1 << (16 + FATAL_LOCKSTEP);
  localparam logic [31:0] CAUSE_FATAL_ALL = 32'h001f_0000;

  // The lockstep error of a frozen pair raises the fatal alert by the third cycle
  // after the first cycle with a difference
  localparam int unsigned IDLE_ALERT_DELAY = 3;
  localparam int unsigned FEED_WAIT_LIMIT = 200000;
  localparam int unsigned ZEROIZE_FEED_TRANSFER = 20;
  localparam int unsigned READOUT_FLIP_DELAY = 100;

  // Stop the idle watch of the decoder clocks and require that it checked something
  task automatic check_idle_clocks();
    fault.clock_watch = 1'b0;
    repeat (2) @(negedge ctl.clk);
    $display("[%0d] idle clocks: %0d decodes, %0d idle stretches, %0d cycles checked", ctl.cycle,
             fault.clock_decodes, fault.clock_stretches, fault.clock_checked);
    igp_check::require("idle clocks: a decode seen", fault.clock_decodes != 0);
    igp_check::require("idle clocks: an idle cycle checked", fault.clock_checked != 0);
  endtask

  // Per-cycle log of the running command, as the design sees it
  int unsigned enc_pulses[$];
  int unsigned gmd_pulses[$];
  int unsigned hlp_pulses[$];
  int unsigned kc_pulses[$];
  int unsigned pass_pulses[$];
  int unsigned level_pulses[$];
  int unsigned feed_cycles[$];
  int unsigned read_cycles[$];
  int unsigned clear_cycles[$];
  int unsigned start_cycles[$];
  int unsigned flag_bad_cycle = 0;

  // Window schedule of the reference run, counted from the GMD start
  int unsigned schedule_enc[$];
  int unsigned schedule_gmd[$];
  int unsigned schedule_hlp[$];
  int unsigned schedule_kc[$];
  int unsigned schedule_pass[$];
  int unsigned schedule_level[$];

  task automatic clear_log();
    enc_pulses.delete();
    gmd_pulses.delete();
    hlp_pulses.delete();
    kc_pulses.delete();
    pass_pulses.delete();
    level_pulses.delete();
    feed_cycles.delete();
    read_cycles.delete();
    clear_cycles.delete();
    start_cycles.delete();
    flag_bad_cycle = 0;
  endtask

  task automatic watch_pair();
    forever begin
      @(posedge ctl.clk);
      if (fault.enc_done === 1'b1) enc_pulses.push_back(ctl.cycle);
      if (fault.gmd_done === 1'b1) gmd_pulses.push_back(ctl.cycle);
      if (fault.hlp_done === 1'b1) hlp_pulses.push_back(ctl.cycle);
      if (fault.kc_done === 1'b1) kc_pulses.push_back(ctl.cycle);
      if (fault.pass_done === 1'b1) pass_pulses.push_back(ctl.cycle);
      if (fault.window_level_done === 1'b1) level_pulses.push_back(ctl.cycle);
      if (fault.feed_transfer === 1'b1) feed_cycles.push_back(ctl.cycle);
      if (fault.cand_read === 1'b1) read_cycles.push_back(ctl.cycle);
      if (fault.datapath_clear === 1'b1) clear_cycles.push_back(ctl.cycle);
      if (fault.gmd_start === 1'b1) start_cycles.push_back(ctl.cycle);
      if (ctl.rst_n === 1'b1 && fault.flag_state !== CODE_GOOD && flag_bad_cycle == 0)
        flag_bad_cycle = ctl.cycle;
    end
  endtask

  task automatic start_watches();
    fork
      watch_pair();
      note_fatal_rise();
    join_none
  endtask

  // Pulses of one log at or after a cycle
  function automatic int unsigned count_from(ref int unsigned cycles[$], input int unsigned first);
    int unsigned count = 0;
    foreach (cycles[i]) if (cycles[i] >= first) count++;
    return count;
  endfunction

  // First entry of a log at or after a cycle, zero if none
  function automatic int unsigned first_from(ref int unsigned cycles[$], input int unsigned first);
    foreach (cycles[i]) if (cycles[i] >= first) return cycles[i];
    return 0;
  endfunction

  // Arm or fire a pair flip with the fields the generator gave
  task automatic pair_flip(string name);
    fault.target = exp.get_int({name, ".target"});
    fault.trigger = exp.get_int({name, ".trigger"});
    fault.trigger_at = exp.get_int({name, ".at"});
    fault.mask = exp.get({name, ".mask"});
    request(FAULT_PAIR_FLIP);
  endtask

  // Reconstruct with a window of the specification's length, then fill a slot from
  // the root and fetch it on its port
  task automatic pair_checked_root(string name, ref int unsigned lengths[$]);
    int unsigned first = env.nvm.log.size();
    int unsigned length;
    logic [31:0] data;
    clear_log();
    do_reconstruct(name);
    length = window_length(name, first);
    igp_check::equal({name, ": window cycles"}, length, igp_spec::window_cycles);
    lengths.push_back(length);
    do_derive({name, ".derive"});
    do_sideload({name, ".sideload"});
    apb.read_check({name, ": ALERT_CAUSE"}, REG_ALERT_CAUSE, 32'h0);
    igp_check::equal({name, ": lockstep flag"}, flag_bad_cycle, 0);
    $display("[%0d] %s: window %0d cycles, %0d feed transfers, %0d candidate reads", ctl.cycle,
             name, length, feed_cycles.size(), read_cycles.size());
  endtask

  // Run a command armed with a fault until it posts ERR_FAULT, and check the fatal
  // causes, the window, the zeroize, the refused pushes and sideloads, then reset
  task automatic fatal_command(string name, logic [3:0] opcode, bit window,
                               logic [31:0] causes, ref int unsigned lengths[$]);
    int unsigned first = env.nvm.log.size();
    int unsigned start = ctl.cycle;
    int unsigned result_cycle;
    int unsigned empty_cycle;
    logic [31:0] data;

    fault.fatal_allowed = 1'b1;
    fatal_rise_cycle = 0;
    env.use_readout(name);
    push_check(name, opcode, 3'd0, 4'd0, 4'd0, 1'b0);

    // The result comes at the window end and no port gets a key from then on
    watch_on = 1'b1;
    fork
      watch_fault();
      begin
        while (ctl.irq !== 1'b1) begin
          @(posedge ctl.clk);
          if (ctl.alert_fatal === 1'b1 && ctl.irq !== 1'b1)
            $fatal(1, "%s: o_alert_fatal rose in cycle %0d, before the result", name, ctl.cycle);
          if (ctl.cycle - start > env.command_limit) $fatal(1, "%s: no result", name);
        end
        result_cycle = ctl.cycle;
        env.puf.note_abort();
        wait_cycle(result_cycle + FAULT_ALERT_DELAY - APB_SAMPLE_DELAY);
        apb.read(REG_ALERT_CAUSE, data);
        $display("[%0d] %s: fault fired %0d, result shown in cycle %0d, ALERT_CAUSE %08h",
                 ctl.cycle, name, fault.fired, result_cycle, data);
        request(FAULT_DISARM);
        igp_check::equal({name, ": fault fired"}, fault.fired, 1'b1);
        igp_check::equal($sformatf("%s: fatal causes %0d cycles after the result", name,
                                   FAULT_ALERT_DELAY), data & CAUSE_FATAL_ALL, causes);
        igp_check::require($sformatf("%s: o_alert_fatal rose in cycle %0d, result in cycle %0d",
                                     name, fatal_rise_cycle, result_cycle),
                           fatal_rise_cycle >= result_cycle &&
                           fatal_rise_cycle <= result_cycle + FAULT_ALERT_DELAY);

        // Vault empty and sideloads refused within the zeroize bound
        fork
          env.engine[0].fetch_check({name, ": sideload after the result"}, 3'd0, 1'b1, 256'h0);
          begin
            do begin
              apb.read(REG_VAULT_STATUS, data);
            end while (data != 32'h0 && ctl.cycle - result_cycle <= ZEROIZE_CLEAR_LIMIT);
            empty_cycle = ctl.cycle;
          end
        join
        igp_check::equal({name, ": VAULT_STATUS after the result"}, data, 32'h0);
        igp_check::require($sformatf("%s: vault read empty %0d cycles after the result", name,
                                     empty_cycle - result_cycle),
                           empty_cycle - result_cycle <= ZEROIZE_CLEAR_LIMIT);
        igp_check::require($sformatf("%s: sideload refused %0d cycles after the result", name,
                                     env.engine[0].last_ack_cycle - result_cycle),
                           env.engine[0].last_ack_cycle - result_cycle <= ZEROIZE_CLEAR_LIMIT);
        if (window) begin
          int unsigned length = window_length(name, first);
          igp_check::equal({name, ": window cycles"}, length, igp_spec::window_cycles);
          lengths.push_back(length);
        end

        // The zeroize keeps the result, and every later push is refused
        wait_fault_zeroize(name, result_cycle);
        env.check_vault(name, exp.get({name, ".vault"}));
        apb.read_check({name, ": DISCARDED"}, REG_DISCARDED, 32'h0);
        apb.read(REG_STATUS, data);
        igp_check::equal({name, ": STATUS.fatal"}, data[STATUS_FATAL], 1'b1);
        igp_check::equal({name, ": STATUS.res_count"}, igp_regs::res_count(data), 1);
        pop_check(name, opcode, ST_ERR_FAULT);
        apb.read(REG_RESULT, data);
        igp_check::equal({name, ": RESULT valid after the pop"}, data[31], 1'b0);
        push_check({name, ": reconstruct after the fault"}, OP_RECONSTRUCT, 3'd0, 4'd0, 4'd0,
                   1'b1);
        push_check({name, ": derive after the fault"}, OP_DERIVE, 3'd1, PARENT_ROOT, 4'h5, 1'b1);
        env.check_no_keys(name);
        env.cycles(20);
        watch_on = 1'b0;
      end
    join
    igp_check::equal({name, ": cycles with a key on a port after the result"}, watch_keys, 0);
    igp_check::equal({name, ": cycles with o_alert_fatal low after it rose"}, watch_fatal_low, 0);

    // Reset clears the fatal state
    env.reset();
    request(FAULT_CHECKS_ON);
    fault.fatal_allowed = 1'b0;
    igp_check::equal({name, ": o_alert_fatal after reset"}, ctl.alert_fatal, 1'b0);
    apb.read_check({name, ": ALERT_CAUSE after reset"}, REG_ALERT_CAUSE, 32'h0);
    env.wait_wipe();
    env.configure(ABORT_SETTLE, PWR_OFF_RESET);
  endtask

  // Check every window of a test against the specification's length
  function automatic void check_pair_windows(string what, ref int unsigned lengths[$]);
    check_windows(what, lengths);
    foreach (lengths[i])
      igp_check::equal($sformatf("%s: window %0d cycles", what, i), lengths[i], igp_spec::window_cycles);
  endfunction

  // 1 and 4. Flips of either copy inside the window, and a repeated or skipped feed
  // transfer, each posting ERR_FAULT with the lockstep cause at the window end

  task test_pair_fault();
    int unsigned faults = exp.get_int("faults");
    int unsigned lengths[$];
    start_watches();
    start_device(0, ABORT_SETTLE, PWR_OFF_RESET);
    load_record("nvm");
    pair_checked_root("start", lengths);
    for (int unsigned i = 0; i < faults; i++) begin
      string name = $sformatf("pf%0d", i);
      string run = {name, ".run"};
      do_derive({name, ".slot"});
      clear_log();
      pair_flip(name);
      fatal_command(run, OP_RECONSTRUCT, 1'b1, CAUSE_FAULT | CAUSE_LOCKSTEP, lengths);
      if (exp.get_int({name, ".target"}) == TARGET_SYMBOL)
        $display("[%0d] %s: symbol counter held %0d after transfer %0d, %0d transfers in all",
                 ctl.cycle, run, fault.seen, exp.get_int({name, ".at"}) - 1, feed_cycles.size());
      else if (exp.get_int({name, ".trigger"}) == TRIGGER_READ)
        $display("[%0d] %s: symbol %0d flipped at candidate read %0d", ctl.cycle, run,
                 fault.symbol, exp.get_int({name, ".at"}));
      igp_check::require({run, ": lockstep flag set"}, flag_bad_cycle != 0);
      pair_checked_root({name, ".after"}, lengths);
    end
    check_pair_windows("pair_fault", lengths);
  endtask

  // 2, 3, 8 and 9. A frozen pair, zeroizes around the decode and a reset inside it

  task test_pair_idle();
    int unsigned lengths[$];
    int unsigned gmd_offset;
    int unsigned clear_delay = 0;
    int unsigned write_delay = 0;
    start_watches();
    start_device(0, ABORT_SETTLE, PWR_OFF_RESET);
    load_record("nvm");
    pair_checked_root("start", lengths);
    igp_check::equal("start: GMD done pulses", gmd_pulses.size(), 1);
    gmd_offset = gmd_pulses[0] - env.nvm.last_read_cycle;
    $display("[%0d] start: GMD done %0d cycles after the window opened", ctl.cycle, gmd_offset);

    // Compared side of the frozen pair: fatal at once
    for (int unsigned i = 0; i < exp.get_int("idle_fatal"); i++)
      idle_fatal($sformatf("if%0d", i));

    // A flip on the compared side while a reconstruct reads the SRAM
    readout_fatal("bf", lengths);

    // An internal register that the next decode overwrites
    env.wait_idle();
    pair_flip("rx");
    pair_checked_root("rx.after", lengths);

    // Registers that the next decode uses: the feed transfer count of each copy and
    // the first stage of each comparator delay register, which reaches the compare
    // only when the decoder clocks run again
    for (int unsigned i = 0; i < exp.get_int("next_decode"); i++) begin
      string name = $sformatf("nd%0d", i);
      do_derive({name, ".slot"});
      env.wait_idle();
      clear_log();
      pair_flip(name);
      fatal_command({name, ".run"}, OP_RECONSTRUCT, 1'b1, CAUSE_FAULT | CAUSE_LOCKSTEP, lengths);
      igp_check::require({name, ": lockstep flag set"}, flag_bad_cycle != 0);
      pair_checked_root({name, ".after"}, lengths);
    end

    // Zeroize in mid-decode, then with its clear in the cycle of copy A's GMD done and
    // in each of the two cycles after it
    for (int unsigned i = 0; i < exp.get_int("zc.count"); i++) begin
      string name = $sformatf("zc%0d", i);
      string run = {name, ".run"};
      int unsigned first = env.nvm.log.size();
      int unsigned call_cycle;
      int unsigned write_cycle;
      int unsigned clear_cycle;
      clear_log();
      env.use_readout(run);
      push_check(run, OP_RECONSTRUCT, 3'd0, 4'd0, 4'd0, 1'b0);
      if (i == 0) begin
        int unsigned start = ctl.cycle;
        while (feed_cycles.size() < ZEROIZE_FEED_TRANSFER) begin
          @(posedge ctl.clk);
          if (ctl.cycle - start > FEED_WAIT_LIMIT) $fatal(1, "%s: feed never started", run);
        end
      end else begin
        wait_beats(first, SPEC_RECORD_WORDS);
        wait_cycle(env.nvm.last_read_cycle + gmd_offset + (i - 1) - clear_delay - write_delay);
      end
      call_cycle = ctl.cycle;
      zeroize(write_cycle);
      zeroize_outcome(run, 1);
      clear_cycle = first_from(clear_cycles, write_cycle);
      igp_check::require({run, ": clear after the ZEROIZE write"}, clear_cycle != 0);
      if (i == 0) begin
        clear_delay = clear_cycle - write_cycle;
        write_delay = write_cycle - call_cycle;
        $display("[%0d] %s: clear %0d cycles after the ZEROIZE write, %0d feed transfers",
                 ctl.cycle, run, clear_delay, feed_cycles.size());
      end else begin
        int unsigned gmd_cycle = env.nvm.last_read_cycle + gmd_offset;
        igp_check::require($sformatf("%s: clear in cycle %0d, GMD done due in cycle %0d", run,
                                     clear_cycle, gmd_cycle), clear_cycle == gmd_cycle + i - 1);
        igp_check::equal({run, ": cycle of copy A's GMD done"}, first_from(gmd_pulses, 0),
                         gmd_cycle);
        $display("[%0d] %s: clear %0d cycles after copy A's GMD done", ctl.cycle, run,
                 clear_cycle - gmd_cycle);
      end
      apb.read_check({run, ": ALERT_CAUSE"}, REG_ALERT_CAUSE, 32'h0);
      igp_check::equal({run, ": o_alert_fatal"}, ctl.alert_fatal, 1'b0);
      igp_check::equal({run, ": lockstep flag"}, flag_bad_cycle, 0);
      pair_checked_root({name, ".after"}, lengths);
    end

    // Reset in mid-decode and a read in the first cycle after it
    begin
      int unsigned start;
      clear_log();
      env.use_readout("rs.run");
      push_check("rs.run", OP_RECONSTRUCT, 3'd0, 4'd0, 4'd0, 1'b0);
      start = ctl.cycle;
      while (feed_cycles.size() < ZEROIZE_FEED_TRANSFER) begin
        @(posedge ctl.clk);
        if (ctl.cycle - start > FEED_WAIT_LIMIT) $fatal(1, "rs.run: feed never started");
      end
      reset_release(4);
      apb.read_check("rs.run: STATUS in the first cycle after reset", REG_STATUS, 32'h0000_0400);
      env.wait_wipe();
      env.configure(ABORT_SETTLE, PWR_OFF_RESET);
      pair_checked_root("rs.after", lengths);
    end
    check_pair_windows("pair_idle", lengths);
  endtask

  // Fill two slots, flip a register of the frozen pair, and check the fatal alert
  // by the third cycle, the lockstep cause, the zeroize and the refused commands.
  // A sideload may still be served until the alert rises, so the ports are watched
  // for keys from the cycle after it.
  task automatic idle_fatal(string name);
    logic [31:0] data;
    int unsigned flip_cycle;
    int unsigned empty_cycle;
    int unsigned start;
    run_steps(name);
    fault.target = exp.get_int({name, ".target"});
    fault.trigger = TRIGGER_NOW;
    fault.mask = exp.get({name, ".mask"});
    fault.fatal_allowed = 1'b1;
    fatal_rise_cycle = 0;
    request(FAULT_PAIR_FLIP);
    flip_cycle = fault.fault_cycle;
    start = ctl.cycle;
    while (ctl.alert_fatal !== 1'b1) begin
      @(posedge ctl.clk);
      if (ctl.cycle - start > ZEROIZE_CLEAR_LIMIT) $fatal(1, "%s: no fatal alert", name);
    end
    $display("[%0d] %s: register flipped in cycle %0d, o_alert_fatal rose in cycle %0d",
             ctl.cycle, name, flip_cycle, fatal_rise_cycle);
    igp_check::require($sformatf("%s: o_alert_fatal rose %0d cycles after the flip", name,
                                 fatal_rise_cycle - flip_cycle),
                       fatal_rise_cycle > flip_cycle &&
                       fatal_rise_cycle <= flip_cycle + IDLE_ALERT_DELAY);
    watch_on = 1'b1;
    fork
      watch_fault();
      begin
        fork
          env.engine[0].fetch_check({name, ": sideload after the alert"}, 3'd0, 1'b1, 256'h0);
          begin
            do begin
              apb.read(REG_VAULT_STATUS, data);
            end while (data != 32'h0 && ctl.cycle - flip_cycle <= ZEROIZE_CLEAR_LIMIT);
            empty_cycle = ctl.cycle;
          end
        join
        igp_check::equal({name, ": VAULT_STATUS after the flip"}, data, 32'h0);
        igp_check::require($sformatf("%s: vault read empty %0d cycles after the flip", name,
                                     empty_cycle - flip_cycle),
                           empty_cycle - flip_cycle <= ZEROIZE_CLEAR_LIMIT);
        push_check({name, ": push after the flip"}, OP_RECONSTRUCT, 3'd0, 4'd0, 4'd0, 1'b1);
        apb.read_check({name, ": ALERT_CAUSE"}, REG_ALERT_CAUSE, CAUSE_LOCKSTEP | CAUSE_SIDELOAD);
        env.check_alert({name, ": refused sideload"}, RECOV_SIDELOAD);
        apb.read(REG_STATUS, data);
        igp_check::equal({name, ": STATUS.fatal"}, data[STATUS_FATAL], 1'b1);
        wait_zeroize(name);
        apb.read_check({name, ": DISCARDED"}, REG_DISCARDED, 32'h0);
        apb.read(REG_STATUS, data);
        igp_check::equal({name, ": STATUS.res_count"}, igp_regs::res_count(data), 0);
        env.check_vault({name, ": after the zeroize"}, 32'h0);
        env.check_no_keys(name);
        env.cycles(20);
        watch_on = 1'b0;
      end
    join
    igp_check::equal({name, ": cycles with a key on a port after the alert"}, watch_keys, 0);
    igp_check::equal({name, ": cycles with o_alert_fatal low after it rose"}, watch_fatal_low, 0);

    // Reset clears the alert
    env.reset();
    fault.fatal_allowed = 1'b0;
    igp_check::equal({name, ": o_alert_fatal after reset"}, ctl.alert_fatal, 1'b0);
    apb.read_check({name, ": ALERT_CAUSE after reset"}, REG_ALERT_CAUSE, 32'h0);
    env.wait_wipe();
    env.configure(ABORT_SETTLE, PWR_OFF_RESET);
  endtask

  // Flip a compared register of the pair in the readout of a reconstruct, before its
  // window. The alert comes by the third cycle, and the command ends without a result.
  task automatic readout_fatal(string name, ref int unsigned lengths[$]);
    string run = {name, ".run"};
    logic [31:0] data;
    int unsigned flip_cycle;
    int unsigned start;
    pair_checked_root({name, ".before"}, lengths);
    clear_log();
    env.use_readout(run);
    fault.fatal_allowed = 1'b1;
    fatal_rise_cycle = 0;
    push_check(run, OP_RECONSTRUCT, 3'd0, 4'd0, 4'd0, 1'b0);
    start = ctl.cycle;
    while (env.puf.vif.pwr_req !== 1'b1) begin
      @(posedge ctl.clk);
      if (ctl.cycle - start > FEED_WAIT_LIMIT) $fatal(1, "%s: no readout", run);
    end
    env.cycles(READOUT_FLIP_DELAY);
    env.puf.note_abort();
    ctl.zeroize_window <= 1'b1;
    fault.target = exp.get_int({name, ".target"});
    fault.trigger = TRIGGER_NOW;
    fault.mask = exp.get({name, ".mask"});
    request(FAULT_PAIR_FLIP);
    flip_cycle = fault.fault_cycle;
    while (ctl.alert_fatal !== 1'b1) begin
      @(posedge ctl.clk);
      if (ctl.cycle - flip_cycle > ZEROIZE_CLEAR_LIMIT) $fatal(1, "%s: no fatal alert", run);
    end
    $display("[%0d] %s: register flipped in cycle %0d of the readout, alert in cycle %0d",
             ctl.cycle, run, flip_cycle, fatal_rise_cycle);
    igp_check::require($sformatf("%s: o_alert_fatal rose %0d cycles after the flip", run,
                                 fatal_rise_cycle - flip_cycle),
                       fatal_rise_cycle > flip_cycle &&
                       fatal_rise_cycle <= flip_cycle + IDLE_ALERT_DELAY);

    // The zeroize discards the running command and posts nothing
    wait_zeroize(run);
    apb.read_check({run, ": ALERT_CAUSE fatal causes"}, REG_ALERT_CAUSE, CAUSE_LOCKSTEP,
                   CAUSE_FATAL_ALL);
    apb.read_check({run, ": DISCARDED"}, REG_DISCARDED, 32'd1);
    apb.read(REG_STATUS, data);
    igp_check::equal({run, ": STATUS.res_count"}, igp_regs::res_count(data), 0);
    igp_check::equal({run, ": STATUS.fatal"}, data[STATUS_FATAL], 1'b1);
    apb.read(REG_RESULT, data);
    igp_check::equal({run, ": RESULT valid"}, data[31], 1'b0);
    env.check_vault(run, 32'h0);
    igp_check::equal({run, ": PUF power request"}, env.puf.vif.pwr_req, 1'b0);
    push_check({run, ": push after the flip"}, OP_RECONSTRUCT, 3'd0, 4'd0, 4'd0, 1'b1);
    env.check_no_keys(run);

    env.reset();
    fault.fatal_allowed = 1'b0;
    apb.read_check({run, ": ALERT_CAUSE after reset"}, REG_ALERT_CAUSE, 32'h0);
    env.wait_wipe();
    env.configure(ABORT_SETTLE, PWR_OFF_RESET);
    pair_checked_root({name, ".after"}, lengths);
  endtask

  // 5. Decision codes forced to a value that is neither good nor bad from stage 3,
  // on a record that fails its tag and on a good one

  task test_window_code();
    int unsigned lengths[$];
    start_watches();
    start_device(0, ABORT_SETTLE, PWR_OFF_RESET);
    load_record("nvm");
    pair_checked_root("start", lengths);
    for (int unsigned i = 0; i < exp.get_int("codes"); i++) begin
      string name = $sformatf("wc%0d", i);
      bit failing = exp.get({name, ".failing"}) != 0;
      pair_checked_root({name, ".before"}, lengths);
      if (failing) run_step_flip({name, ".flip"});
      clear_log();
      fault.target = exp.get_int({name, ".code"});
      fault.mask = exp.get({name, ".value"});
      request(FAULT_CODE_ARM);
      $display("[%0d] %s: code %0d forced to %02b, tag %s", ctl.cycle, name, fault.target,
               fault.mask[1:0], failing ? "failing" : "good");
      fatal_command({name, ".run"}, OP_RECONSTRUCT, 1'b1, CAUSE_FAULT, lengths);
      if (failing) run_step_flip({name, ".restore"});
    end
    pair_checked_root("end", lengths);
    check_pair_windows("window_code", lengths);
  endtask

  // 6. A done pulse stopped or delayed in each window stage

  task test_window_done();
    int unsigned lengths[$];
    int unsigned stage_end[WINDOW_STAGES + 1];
    start_watches();
    start_device(0, ABORT_SETTLE, PWR_OFF_RESET);
    load_record("nvm");
    pair_checked_root("start", lengths);
    window_schedule("start", stage_end);
    for (int unsigned i = 0; i < exp.get_int("dones"); i++) begin
      string name = $sformatf("wd%0d", i);
      int unsigned stage = exp.get_int({name, ".stage"});
      int unsigned net = exp.get_int({name, ".net"});
      int unsigned pulse = exp.get_int({name, ".pulse"});
      int unsigned due = scheduled_done(net, pulse);
      int unsigned delay = 0;
      int unsigned late = exp.get_int({name, ".late"});
      if (late != 0) delay = stage_end[stage] - due + late;
      clear_log();
      fault.target = net;
      fault.trigger_at = pulse;
      fault.mask = delay;
      request(FAULT_DONE_ARM);
      $display("[%0d] %s: done %0d pulse %0d of stage %0d (%0d cycles after the GMD start) %s",
               ctl.cycle, name, net, pulse, stage, due,
               delay == 0 ? "stopped" : $sformatf("delayed %0d", delay));
      fork
        watch_window_wipe();
        fatal_command({name, ".run"}, OP_RECONSTRUCT, 1'b1, CAUSE_FAULT, lengths);
      join
      check_window_wipe({name, ".run"}, stage >= WINDOW_KDF);
      pair_checked_root({name, ".after"}, lengths);
    end
    check_pair_windows("window_done", lengths);
  endtask

  // Response wipe of a faulted window, from the last response lane to the result
  int unsigned window_wipe_lanes;
  int unsigned window_wipe_lane_cycle;
  int window_wipe_regs_last;
  int window_wipe_rows_last;
  logic window_wipe_rdata_at_bound;
  logic [7:0] window_wipe_regs_seen;

  task automatic watch_window_wipe();
    window_wipe_lanes = 0;
    window_wipe_regs_last = -1;
    window_wipe_rows_last = -1;
    window_wipe_rdata_at_bound = 1'bx;
    window_wipe_regs_seen = '0;
    while (ctl.irq !== 1'b1) begin
      @(posedge ctl.clk);
      if (window_wipe_lanes > 0) begin
        int offset = int'(ctl.cycle - window_wipe_lane_cycle);
        logic [7:0] regs = fault.secret_set;
        regs[SECRET_RDATA_BIT] = 1'b0;
        if (regs != 0) begin
          window_wipe_regs_last = offset;
          window_wipe_regs_seen |= regs;
        end
        if (offset > 0 && fault.secret_rows_set != 0) window_wipe_rows_last = offset;
        if (offset == int'(WIPE_RDATA_RECONSTRUCT))
          window_wipe_rdata_at_bound = fault.secret_set[SECRET_RDATA_BIT];
      end
      if (fault.kdf_last_lane === 1'b1) begin
        window_wipe_lanes++;
        window_wipe_lane_cycle = ctl.cycle;
        fault.secret_watch = 1'b1;
      end
    end
    fault.secret_watch = 1'b0;
  endtask

  // From the KDF stage on the rebuild has started, and the response must be wiped
  // within the bounds of a working block whatever its done does
  function automatic void check_window_wipe(string name, bit bounded);
    $display("%s: %0d last response lanes, registers %02h last set %0d cycles after it, rows %0d, read data %b at the bound",
             name, window_wipe_lanes, window_wipe_regs_seen, window_wipe_regs_last,
             window_wipe_rows_last, window_wipe_rdata_at_bound);
    if (!bounded) return;
    igp_check::equal({name, ": last response lanes taken"}, window_wipe_lanes, 1);
    igp_check::require($sformatf("%s: registers %02h set %0d cycles after the last lane", name,
                                 window_wipe_regs_seen, window_wipe_regs_last),
                       window_wipe_regs_last < int'(WIPE_REGS_RECONSTRUCT));
    igp_check::require($sformatf("%s: work RAM rows set %0d cycles after the last lane", name,
                                 window_wipe_rows_last),
                       window_wipe_rows_last < int'(WIPE_ROWS_RECONSTRUCT));
    igp_check::equal($sformatf("%s: read data register %0d cycles after the last lane", name,
                               WIPE_RDATA_RECONSTRUCT), window_wipe_rdata_at_bound, 1'b0);
  endfunction

  // Note the done pulses of the reference window, counted from the GMD start up to
  // the window end, and the last done of each stage
  task automatic window_schedule(string name, ref int unsigned stage_end[WINDOW_STAGES + 1]);
    int unsigned origin;
    int unsigned close;
    igp_check::equal({name, ": GMD starts"}, start_cycles.size(), 1);
    origin = start_cycles[0];
    close = env.nvm.last_read_cycle + igp_spec::window_cycles;
    offsets_in(enc_pulses, origin, close, schedule_enc);
    offsets_in(gmd_pulses, origin, close, schedule_gmd);
    offsets_in(hlp_pulses, origin, close, schedule_hlp);
    offsets_in(kc_pulses, origin, close, schedule_kc);
    offsets_in(pass_pulses, origin, close, schedule_pass);
    offsets_in(level_pulses, origin, close, schedule_level);
    igp_check::equal({name, ": pass pulses in the window"}, schedule_pass.size(), 1);
    igp_check::equal({name, ": level-1 dones in the window"}, schedule_level.size(), 1);
    igp_check::equal({name, ": encoder dones in the window"}, schedule_enc.size(), 2);
    igp_check::equal({name, ": GMD dones in the window"}, schedule_gmd.size(), 1);
    igp_check::equal({name, ": helper dones in the window"}, schedule_hlp.size(), 2);
    igp_check::equal({name, ": Keccak dones in the window"}, schedule_kc.size(), 3);
    if (schedule_pass.size() != 1 || schedule_level.size() != 1 || schedule_enc.size() != 2 ||
        schedule_gmd.size() != 1 || schedule_hlp.size() != 2 || schedule_kc.size() != 3)
      $fatal(1, "%s: the window's done pulses are not those of its seven stages", name);

    // Take the last done of each stage
    stage_end[1] = schedule_pass[0];
    stage_end[2] = schedule_level[0];
    if (schedule_hlp[0] > stage_end[2]) stage_end[2] = schedule_hlp[0];
    if (schedule_kc[0] > stage_end[2]) stage_end[2] = schedule_kc[0];
    stage_end[3] = schedule_enc[0];
    stage_end[4] = schedule_gmd[0];
    stage_end[5] = schedule_kc[1] > schedule_enc[1] ? schedule_kc[1] : schedule_enc[1];
    stage_end[6] = schedule_kc[2];
    stage_end[7] = schedule_hlp[1];
    $display("%s: GMD start %0d cycles into the window, stages end %0d, %0d, %0d, %0d, %0d, %0d and %0d after it",
             name, origin - env.nvm.last_read_cycle, stage_end[1], stage_end[2], stage_end[3],
             stage_end[4], stage_end[5], stage_end[6], stage_end[7]);
    for (int unsigned stage = 2; stage <= WINDOW_STAGES; stage++)
      igp_check::require($sformatf("%s: stage %0d ends after stage %0d", name, stage, stage - 1),
                         stage_end[stage] > stage_end[stage - 1]);
  endtask

  function automatic void offsets_in(ref int unsigned cycles[$], input int unsigned origin,
                                     input int unsigned close, ref int unsigned offsets[$]);
    foreach (cycles[i])
      if (cycles[i] > origin && cycles[i] <= close) offsets.push_back(cycles[i] - origin);
  endfunction

  function automatic int unsigned scheduled_done(int unsigned net, int unsigned pulse);
    case (net)
      DONE_ENC: return schedule_enc[pulse - 1];
      DONE_GMD: return schedule_gmd[pulse - 1];
      DONE_HLP: return schedule_hlp[pulse - 1];
      DONE_PASS: return schedule_pass[pulse - 1];
      DONE_LEVEL: return schedule_level[pulse - 1];
      default: return schedule_kc[pulse - 1];
    endcase
  endfunction

  // Window count upsets, one bit each, on a record that passes its tag

  localparam int unsigned FAULT_COUNT_FLIP = 46;

  // The dispatcher posts when the count reaches the end count, and the result shows
  // two cycles later
  function automatic int unsigned window_end_count();
    return igp_spec::window_cycles - 5;
  endfunction

  task test_window_count();
    int unsigned lengths[$];
    int unsigned stage_end[WINDOW_STAGES + 1];
    int unsigned gmd_offset;
    int unsigned flips = exp.get_int("count_flips");
    int unsigned count_bits = exp.get_int("count_bits");
    logic [31:0] flipped = '0;
    start_watches();
    start_device(0, ABORT_SETTLE, PWR_OFF_RESET);
    load_record("nvm");
    pair_checked_root("start", lengths);
    window_schedule("start", stage_end);
    gmd_offset = start_cycles[0] - env.nvm.last_read_cycle;
    igp_check::equal("window_count: count bits", count_bits, SPEC_WINDOW_COUNT_BITS);
    for (int unsigned i = 0; i < flips; i++) begin
      string name = $sformatf("cf%0d", i);
      int unsigned stage = exp.get_int({name, ".stage"});
      int unsigned back = exp.get_int({name, ".back"});
      count_flip_run(name, gmd_offset + stage_end[stage] - back);
      flipped |= fault.mask;
    end
    igp_check::equal("window_count: bits flipped", flipped, (32'h1 << count_bits) - 1);
    pair_checked_root("end", lengths);
    check_pair_windows("window_count", lengths);
  endtask

  // Flip the count in one cycle of a reconstruct window and check ERR_FAULT and the
  // window's length
  task automatic count_flip_run(string name, int unsigned offset);
    string run = {name, ".run"};
    int unsigned first = env.nvm.log.size();
    int unsigned lengths[$];
    int unsigned opening;
    int unsigned held;
    int unsigned flipped;
    int unsigned length;
    int unsigned expected;
    clear_log();
    fault.fired = 1'b0;
    fault.mask = exp.get({name, ".mask"});
    fork
      fatal_command(run, OP_RECONSTRUCT, 1'b0, CAUSE_FAULT, lengths);
      begin
        wait_beats(first, SPEC_RECORD_WORDS);
        opening = env.nvm.last_read_cycle;
        wait_cycle(opening + offset);
        request(FAULT_COUNT_FLIP);
        held = fault.seen;
        flipped = held ^ fault.mask;
      end
    join
    length = window_length(run, first);
    $display("[%0d] %s: count %0d flipped to %0d %0d cycles into the window, window %0d cycles",
             ctl.cycle, run, held, flipped, fault.fault_cycle - opening, length);
    igp_check::require($sformatf("%s: flip in cycle %0d, result in cycle %0d", run,
                                 fault.fault_cycle, env.irq_rise_cycle),
                       fault.fault_cycle > opening && fault.fault_cycle < env.irq_rise_cycle);

    // A count pushed past the end count posts at once
    if (flipped < held) expected = igp_spec::window_cycles + (held - flipped);
    else if (flipped - held < window_end_count() - held)
      expected = igp_spec::window_cycles - (flipped - held);
    else expected = igp_spec::window_cycles - (window_end_count() - held);
    igp_check::equal({run, ": window cycles with the count moved"}, length, expected);
  endtask

  // 7. Every bit of both unit status registers flipped in the cycle of its handoff

  task test_status_flip();
    int unsigned lengths[$];
    start_watches();
    start_device(0, ABORT_SETTLE, PWR_OFF_RESET);
    load_record("nvm");
    pair_checked_root("start", lengths);
    for (int unsigned i = 0; i < exp.get_int("handoffs"); i++) begin
      string name = $sformatf("sh%0d", i);
      bit enroll = exp.get({name, ".enroll"}) != 0;
      pair_checked_root({name, ".before"}, lengths);
      clear_log();
      fault.status_unit = exp.get_int({name, ".unit"});
      fault.trigger_at = exp.get_int({name, ".pulse"});
      fault.mask = exp.get({name, ".mask"});
      request(FAULT_STATUS_FLIP);
      $display("[%0d] %s: %s status mask %04b at done %0d of the %s", ctl.cycle, name,
               fault.status_unit == UNIT_PUF ? "PUF" : "helper", fault.mask[3:0], fault.trigger_at,
               enroll ? "enroll" : "reconstruct");
      fatal_command({name, ".run"}, enroll ? OP_ENROLL : OP_RECONSTRUCT,
                    exp.get({name, ".window"}) != 0, CAUSE_FAULT, lengths);

      // An enroll that reached its store step has written its own record
      if (enroll) load_record("nvm");
    end
    pair_checked_root("end", lengths);
    check_pair_windows("status_flip", lengths);
  endtask
