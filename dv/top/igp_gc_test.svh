// Generalized concatenated code tests

  // Injected errors: every reconstruct from a fixed readout, with the model's status,
  // both levels' pass flags, key and failing level

  task test_gc_agree();
    int unsigned runs = exp.get_int("runs");
    int unsigned record = 32'hffff_ffff;
    int unsigned levels[3];
    int unsigned first1[SPEC_TRIALS];
    int unsigned first2[SPEC_TRIALS];
    int unsigned boundary[SPEC_LEVELS];
    foreach (levels[i]) levels[i] = 0;

    // The RO port watch counts the off-time from reset, so it starts with the test
    fork
      watch_ro();
    join_none
    foreach (first1[i]) begin
      first1[i] = 0;
      first2[i] = 0;
    end
    env.wait_wipe();
    env.configure();
    for (int unsigned i = 0; i < runs; i++) begin
      string name = $sformatf("gc%0d", i);
      logic [7:0] status = exp.get({name, ".status"});
      int unsigned level = exp.get_int({name, ".level"});
      if (exp.get_int({name, ".record"}) != record) begin
        record = exp.get_int({name, ".record"});
        env.load_record($sformatf("record%0d.hex", record));
      end
      do_reconstruct(name);
      do_derive({name, ".derive"});
      do_sideload({name, ".sideload"});
      levels[level]++;
      if (status == ST_OK) begin
        first1[exp.get_int({name, ".trial1"})]++;
        first2[exp.get_int({name, ".trial2"})]++;
      end
      $display("[%0d] %s: status %02h, level %0d, pass flags %03h", ctl.cycle, name, status,
               level, exp.get({name, ".passed"}));
      apb.write(REG_ALERT_CLEAR, 32'hf);
    end

    gc_ro_runs(levels);

    // Every outcome of both levels, as the model gives it
    $display("gc_agree: %0d SRAM and %0d RO responses, %0d pass, %0d fail at level 1 and %0d at level 2",
             runs, exp.get_int("ro_runs"), levels[0], levels[1], levels[2]);
    $display("gc_agree: first passes at level-1 trials 0 to 4: %0d %0d %0d %0d %0d", first1[0],
             first1[1], first1[2], first1[3], first1[4]);
    $display("gc_agree: first passes at level-2 trials 0 to 4: %0d %0d %0d %0d %0d", first2[0],
             first2[1], first2[2], first2[3], first2[4]);
    for (int unsigned level = 0; level <= SPEC_LEVELS; level++)
      igp_check::require($sformatf("gc_agree: responses failing at level %0d", level),
                         levels[level] > 0);
    for (int unsigned t = 0; t < SPEC_TRIALS; t++) begin
      igp_check::require($sformatf("gc_agree: first pass at level-1 trial %0d", t), first1[t] > 0);
      igp_check::require($sformatf("gc_agree: first pass at level-2 trial %0d", t), first2[t] > 0);
    end
  endtask

  // RO reconstructs with swapped pairs against an RO record enrolled offline
  task automatic gc_ro_runs(ref int unsigned levels[3]);
    int unsigned runs = exp.get_int("ro_runs");
    env.command_limit = RO_COMMAND_LIMIT;
    env.select_source(1'b1, exp.get_int("ro_gate"));
    for (int unsigned i = 0; i < runs; i++) begin
      string name = $sformatf("gr%0d", i);
      int unsigned level = exp.get_int({name, ".level"});
      if (i == 0) env.load_record($sformatf("record%0d.hex", exp.get_int({name, ".record"})));
      use_ro_device(exp.get_int({name, ".rodevice"}));
      ro_command(name, OP_RECONSTRUCT);
      do_derive({name, ".derive"});
      do_sideload({name, ".sideload"});
      levels[level]++;
      $display("[%0d] %s: RO status %02h, level %0d, pass flags %03h", ctl.cycle, name,
               exp.get({name, ".status"}), level, exp.get({name, ".passed"}));
      apb.write(REG_ALERT_CLEAR, 32'hf);
    end
  endtask

  // Zeroize and one-cycle reset in each of the four decode steps

  localparam int unsigned STEP_PASS1 = 1;
  localparam int unsigned STEP_GMD1 = 2;
  localparam int unsigned STEP_PASS2 = 3;
  localparam int unsigned STEP_GMD2 = 4;
  localparam int unsigned STEPS = 4;
  localparam int unsigned ABORT_ZEROIZE = 0;
  localparam int unsigned ABORT_RESET = 1;
  localparam int unsigned STEP_TRANSFER = 20;

  // Offsets from the window's opening, measured in a reference reconstruct
  int unsigned step_offset[STEPS + 1];

  task test_decode_abort();
    int unsigned lengths[$];
    int unsigned runs = exp.get_int("aborts");
    start_watches();
    start_device(0, ABORT_SETTLE, PWR_OFF_RESET);
    load_record("nvm");
    measure_steps("start", lengths);
    for (int unsigned i = 0; i < runs; i++) decode_abort_run($sformatf("da%0d", i), lengths);
    check_pair_windows("decode_abort", lengths);
  endtask

  // A reference reconstruct gives the cycles of the four points: feed transfer 20 of
  // each pass, and halfway from each pass's last transfer to its level's done
  task automatic measure_steps(string name, ref int unsigned lengths[$]);
    int unsigned level_dones = fault.level_dones;
    int unsigned level_cycle = 0;
    int unsigned opening;
    fork
      begin
        while (fault.level_dones == level_dones) @(negedge ctl.clk);
        level_cycle = ctl.cycle;
      end
      pair_checked_root(name, lengths);
    join
    opening = env.nvm.last_read_cycle;
    igp_check::equal({name, ": feed transfers"}, feed_cycles.size(), SPEC_FEED_TRANSFERS);
    igp_check::equal({name, ": GMD dones"}, gmd_pulses.size(), 1);
    if (feed_cycles.size() != SPEC_FEED_TRANSFERS || gmd_pulses.size() != 1 || level_cycle == 0)
      $fatal(1, "%s: decode steps not seen", name);
    step_offset[STEP_PASS1] = feed_cycles[STEP_TRANSFER - 1] - opening;
    step_offset[STEP_GMD1] = (feed_cycles[SPEC_BLOCKS - 1] + level_cycle) / 2 - opening;
    step_offset[STEP_PASS2] = feed_cycles[SPEC_BLOCKS + STEP_TRANSFER - 1] - opening;
    step_offset[STEP_GMD2] = (feed_cycles[SPEC_FEED_TRANSFERS - 1] + gmd_pulses[0]) / 2 - opening;
    $display("[%0d] %s: last level-1 transfer %0d, level-1 done %0d, last transfer %0d, GMD done %0d cycles into the window",
             ctl.cycle, name, feed_cycles[SPEC_BLOCKS - 1] - opening, level_cycle - opening,
             feed_cycles[SPEC_FEED_TRANSFERS - 1] - opening, gmd_pulses[0] - opening);
    igp_check::require({name, ": level-1 done between the passes"},
                       level_cycle > feed_cycles[SPEC_BLOCKS - 1] &&
                       level_cycle <= feed_cycles[SPEC_BLOCKS]);
  endtask

  task automatic decode_abort_run(string name, ref int unsigned lengths[$]);
    string run = {name, ".run"};
    int unsigned step = exp.get_int({name, ".step"});
    int unsigned kind = exp.get_int({name, ".kind"});
    int unsigned first = env.nvm.log.size();
    int unsigned level_dones = fault.level_dones;
    int unsigned gmd_dones = fault.gmd_dones;
    int unsigned opening;
    int unsigned at;
    int unsigned transfers;
    int unsigned write_cycle;
    logic [31:0] data;
    clear_log();
    env.use_readout(run);
    push_check(run, OP_RECONSTRUCT, 3'd0, 4'd0, 4'd0, 1'b0);
    wait_beats(first, SPEC_RECORD_WORDS);
    opening = env.nvm.last_read_cycle;

    // Stop the decode at its point, with an access in the first cycle after
    if (kind == ABORT_ZEROIZE) begin
      wait_cycle(opening + step_offset[step] - APB_WRITE_CYCLES);
      zeroize(write_cycle);
      at = write_cycle;
      apb.read(REG_STATUS, data);
      igp_check::equal({run, ": STATUS.zeroize_busy in the first cycle after the write"},
                       igp_regs::zeroize_busy(data), 1'b1);
    end else begin
      wait_cycle(opening + step_offset[step]);
      at = ctl.cycle;
      reset_one_edge();
      apb.read_check({run, ": STATUS in the first cycle after reset"}, REG_STATUS,
                     32'h0000_0400);
    end
    transfers = count_before(feed_cycles, at);
    $display("[%0d] %s: %s in decode step %0d, %0d cycles into the window, after %0d feed transfers",
             ctl.cycle, run, kind == ABORT_ZEROIZE ? "zeroize" : "one-cycle reset", step,
             at - opening, transfers);

    // Where it landed
    case (step)
      STEP_PASS1: begin
        igp_check::equal({run, ": feed transfers"}, transfers, STEP_TRANSFER);
        igp_check::equal({run, ": level-1 dones"}, fault.level_dones - level_dones, 0);
      end
      STEP_GMD1: begin
        igp_check::equal({run, ": feed transfers"}, transfers, SPEC_BLOCKS);
        igp_check::equal({run, ": level-1 dones"}, fault.level_dones - level_dones, 0);
      end
      STEP_PASS2: begin
        igp_check::equal({run, ": feed transfers"}, transfers, SPEC_BLOCKS + STEP_TRANSFER);
        igp_check::equal({run, ": level-1 dones"}, fault.level_dones - level_dones, 1);
      end
      default: begin
        igp_check::equal({run, ": feed transfers"}, transfers, SPEC_FEED_TRANSFERS);
        igp_check::equal({run, ": level-1 dones"}, fault.level_dones - level_dones, 1);
      end
    endcase
    igp_check::equal({run, ": GMD dones"}, fault.gmd_dones - gmd_dones, 0);

    // No result, no key, and then a reconstruct that loads the model's root
    if (kind == ABORT_ZEROIZE) begin
      zeroize_outcome(run, 1);
      apb.write(REG_INTR_STATE, 32'h7);
    end else begin
      env.wait_wipe();
      env.configure(ABORT_SETTLE, PWR_OFF_RESET);
      env.check_vault({run, ": after reset"}, 32'h0);
    end
    apb.read_check({run, ": ALERT_CAUSE"}, REG_ALERT_CAUSE, 32'h0);
    pair_checked_root({name, ".after"}, lengths);
  endtask

  function automatic int unsigned count_before(ref int unsigned cycles[$], input int unsigned last);
    int unsigned count = 0;
    foreach (cycles[i]) if (cycles[i] <= last) count++;
    return count;
  endfunction
