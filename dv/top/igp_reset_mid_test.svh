// One-cycle reset tests

  localparam int unsigned MID_OFF = 2000;
  localparam int unsigned MID_RETENTION = 1500;
  localparam int unsigned MID_DWELL = 3000;
  localparam int unsigned MID_DWELL_CYCLES = 1000;
  localparam int unsigned MID_READ_WORD = 60;
  localparam int unsigned MID_WRITE_READOUT = 2;
  localparam int unsigned MID_WRITE_WORD = 50;
  localparam int unsigned MID_GATE_MEASURE = 70;
  localparam int unsigned MID_GATE_CYCLES = 300;
  localparam int unsigned MID_READ_MEASURE = 80;
  localparam int unsigned MID_READ_PAIR = 9;
  localparam int unsigned MID_WAIT_LIMIT = 400000;

  // SRAM readout phase whose cycle the reset edge ends
  typedef enum int unsigned {
    MID_READ,
    MID_WRITE,
    MID_DWELL_PHASE
  } mid_phase_e;

  // Outputs seen in the two cycles after the reset edge that are not quiet
  int unsigned mid_loud = 0;

  // Drop i_rst_n at a falling edge, so that exactly one rising edge samples it low and
  // the cycle seen at the port is the one that edge ends. Return at that edge, leaving
  // the next cycle free for an APB access.
  task automatic reset_one_edge();
    ctl.rst_n <= 1'b0;
    @(posedge ctl.clk);
    ctl.rst_n <= 1'b1;
    fork
      check_quiet_after_reset();
    join_none
  endtask

  // Check every output that reset must hold quiet, in the two cycles after the edge: the
  // one with the internal reset low and the one in which the units hold their reset values
  task automatic check_quiet_after_reset();
    for (int unsigned after = 1; after <= 2; after++) begin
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
        $display("[%0d] %0d port groups active in cycle %0d after the reset edge", ctl.cycle, loud,
                 after);
      mid_loud += loud;
    end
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
          found = puf_last_write == SPEC_PUF_WORDS - 1 && vif.cs === 1'b0 &&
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
    reconstruct_ready_cycle = env.ent.last_cycle;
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

  // Reset in the decode and in a digest permutation of the reconstruct window

  // Reset points, as in gen_reset_mid.py
  localparam int unsigned POINT_FEED = 1;
  localparam int unsigned POINT_TRIAL = 2;
  localparam int unsigned POINT_READ = 3;
  localparam int unsigned POINT_PERMUTATION = 4;

  // Arms the note of the cycle in which copy A's RS decoder ends a GMD trial
  localparam int unsigned FAULT_TRIAL_ARM = 47;

  // The trial reset comes this many cycles before the trial's end in the reference
  // run, and the permutation reset halfway through the permutation
  localparam int unsigned TRIAL_BACK = 10;
  localparam int unsigned DIGEST_RATE_LANES = 17;
  localparam int unsigned PERM_CYCLES = 144;

  // Digest lanes taken by the Keccak unit, by cycle
  int unsigned digest_lanes[$];

  task automatic watch_digest_lanes();
    forever begin
      @(posedge ctl.clk);
      if (fault.keccak_lane === 1'b1 && fault.keccak_mode === KM_DIGEST)
        digest_lanes.push_back(ctl.cycle);
    end
  endtask

  // Arm the note of the end of one GMD trial, counted from the arming
  task automatic arm_trial_note(int unsigned trial_end);
    fault.trigger_at = trial_end;
    request(FAULT_TRIAL_ARM);
  endtask

  task test_reset_decode();
    int unsigned lengths[$];
    int unsigned resets = exp.get_int("resets");
    int unsigned trial_end = 0;
    int unsigned trial_offset = 0;
    int unsigned perm_gap = 0;
    int unsigned opening;
    int unsigned block_lane;
    start_watches();
    fork
      watch_digest_lanes();
    join_none
    start_device(0, ABORT_SETTLE, PWR_OFF_RESET);
    load_record("nvm");

    // Reference run: the trial end and the gap after the first digest block
    for (int unsigned i = 0; i < resets; i++) begin
      string name = $sformatf("rs%0d", i);
      if (exp.get_int({name, ".point"}) == POINT_TRIAL) trial_end = exp.get_int({name, ".at"});
    end
    if (trial_end != 0) arm_trial_note(trial_end);
    digest_lanes.delete();
    pair_checked_root("ref", lengths);
    opening = env.nvm.last_read_cycle;
    if (trial_end != 0) begin
      if (!fault.fired) $fatal(1, "ref: GMD trial end %0d never seen", trial_end);
      trial_offset = fault.fault_cycle - opening;
      request(FAULT_DISARM);
    end
    block_lane = first_lane_after(opening, DIGEST_RATE_LANES);
    if (block_lane == 0 || block_lane + 1 >= digest_lanes.size())
      $fatal(1, "ref: %0d digest lanes in the window", digest_lanes.size());
    perm_gap = digest_lanes[block_lane+1] - digest_lanes[block_lane];
    $display("[%0d] ref: trial end %0d (trial %0d) %0d cycles into the window, %0d digest lanes, %0d cycles between lanes %0d and %0d",
             ctl.cycle, trial_end, fault.seen, trial_offset, digest_lanes.size(), perm_gap,
             DIGEST_RATE_LANES, DIGEST_RATE_LANES + 1);
    igp_check::require($sformatf("ref: %0d cycles after the first digest block, permutation of %0d",
                                 perm_gap, PERM_CYCLES), perm_gap >= PERM_CYCLES);

    for (int unsigned i = 0; i < resets; i++)
      reset_decode_run($sformatf("rs%0d", i), trial_offset, lengths);

    check_pair_windows("reset_decode", lengths);
    $display("[%0d] reset_decode: %0d resets, %0d port groups active after a reset edge", ctl.cycle,
             resets, mid_loud);
    igp_check::equal("reset_decode: port groups active after a reset edge", mid_loud, 0);
  endtask

  // Index of the count-th digest lane after a cycle, zero if there is none
  function automatic int unsigned first_lane_after(int unsigned cycle, int unsigned count);
    int unsigned seen = 0;
    foreach (digest_lanes[i]) begin
      if (digest_lanes[i] > cycle) seen++;
      if (seen == count) return i;
    end
    return 0;
  endfunction

  // One reconstruct reset for one edge at its point, an access in the first cycle
  // after it, and a reconstruct that loads the model's root
  task automatic reset_decode_run(string name, int unsigned trial_offset,
                                  ref int unsigned lengths[$]);
    string run = {name, ".run"};
    int unsigned point = exp.get_int({name, ".point"});
    int unsigned at = exp.get_int({name, ".at"});
    int unsigned first = env.nvm.log.size();
    int unsigned opening;
    int unsigned start;
    int unsigned reset_at;
    int unsigned lane_at = 0;
    int unsigned events;
    string what;
    clear_log();
    digest_lanes.delete();
    if (point == POINT_TRIAL && at > 1) arm_trial_note(at - 1);
    env.use_readout(run);
    push_check(run, OP_RECONSTRUCT, 3'd0, 4'd0, 4'd0, 1'b0);
    wait_beats(first, SPEC_RECORD_WORDS);
    opening = env.nvm.last_read_cycle;

    // Wait for the cycle whose edge the reset takes
    start = ctl.cycle;
    forever begin
      @(negedge ctl.clk);
      if (ctl.cycle - start > SPEC_WINDOW_LIMIT) $fatal(1, "%s: reset point never reached", run);
      if (point == POINT_FEED && feed_cycles.size() >= at) break;
      if (point == POINT_READ && read_cycles.size() >= at) break;
      if (point == POINT_TRIAL && ctl.cycle >= opening + trial_offset - TRIAL_BACK) break;
      if (point == POINT_PERMUTATION) begin
        int unsigned lane = first_lane_after(opening, at * DIGEST_RATE_LANES);
        if (lane_at == 0 && lane != 0) lane_at = digest_lanes[lane];
        if (lane_at != 0 && ctl.cycle >= lane_at + PERM_CYCLES / 2) break;
      end
    end
    reset_at = ctl.cycle;
    events = point == POINT_FEED ? feed_cycles.size() :
        point == POINT_READ ? read_cycles.size() : digest_lanes.size();
    reset_one_edge();

    apb.read_check({run, ": STATUS in the first cycle after reset"}, REG_STATUS, 32'h0000_0400);
    igp_check::equal({run, ": cycle of the reset edge"}, ctl.reset_cycle, reset_at);
    igp_check::equal({run, ": o_rst_n after the reset edge"}, ctl.rst_n, 1'b1);

    // Where the reset landed
    case (point)
      POINT_FEED: begin
        what = $sformatf("after feed transfer %0d", events);
        igp_check::equal({run, ": feed transfers"}, feed_cycles.size(), at);
        igp_check::equal({run, ": GMD dones before the reset"}, gmd_pulses.size(), 0);
      end
      POINT_READ: begin
        what = $sformatf("after candidate read %0d", events);
        // Reads may come in back-to-back cycles, and the units take the reset one edge
        // after the port, so up to two more reads can come before it
        igp_check::require($sformatf("%s: %0d candidate reads at the reset, %0d to %0d expected",
                                     run, read_cycles.size(), at, at + 2),
                           read_cycles.size() >= at && read_cycles.size() <= at + 2);
        igp_check::require({run, ": candidate reads after the GMD done"},
                           gmd_pulses.size() == 1 && gmd_pulses[0] < read_cycles[0]);
      end
      POINT_TRIAL: begin
        what = $sformatf("%0d cycles before GMD trial end %0d", TRIAL_BACK, at);
        igp_check::equal({run, ": GMD starts"}, start_cycles.size(), 1);
        igp_check::equal({run, ": feed transfers"}, feed_cycles.size(), RS_N);
        igp_check::equal({run, ": GMD dones before the reset"}, gmd_pulses.size(), 0);
        if (at > 1) begin
          igp_check::equal({run, ": end of the trial before"}, fault.fired, 1'b1);
          igp_check::require($sformatf("%s: trial %0d ended in cycle %0d, reset in cycle %0d",
                                       run, fault.seen, fault.fault_cycle, reset_at),
                             fault.fault_cycle < reset_at);
          what = $sformatf("%s, %0d after trial %0d ended", what, reset_at - fault.fault_cycle,
                           fault.seen);
          request(FAULT_DISARM);
        end
      end
      default: begin
        what = $sformatf("%0d cycles after digest lane %0d", reset_at - lane_at, events);
        igp_check::equal({run, ": digest lanes before the reset"}, events,
                         at * DIGEST_RATE_LANES);
        igp_check::equal({run, ": GMD dones before the reset"}, gmd_pulses.size(), 0);
      end
    endcase
    $display("[%0d] %s: one-cycle reset %0d cycles into the window, %s", ctl.cycle, run,
             reset_at - opening, what);

    env.wait_wipe();
    env.configure(ABORT_SETTLE, PWR_OFF_RESET);
    pair_checked_root({name, ".after"}, lengths);
  endtask
