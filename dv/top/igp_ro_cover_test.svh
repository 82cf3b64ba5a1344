// RO abort points and readout failures

  // Abort points: measurement of the command and the pair whose read starts the reset
  localparam int unsigned CV_STOP_MEASURE = 30;
  localparam int unsigned CV_GAP_MEASURE = 2;
  localparam int unsigned CV_READ_MEASURE = 60;
  localparam int unsigned CV_READ_PAIR = 12;
  localparam int unsigned CV_LAST_PAIR = RO_PAIRS - 1;

  // A ZEROIZE write started after the sampled read of pair 27 completes two cycles
  // later and clears the front end two cycles after that, which is the cycle after
  // the read of pair 31
  localparam int unsigned CV_GAP_ZEROIZE_PAIR = RO_PAIRS - 5;

  // The gap after the read of pair 31 is one cycle long, and the units take a port
  // reset one edge late. A reset started after the sampled read of pair 30 is first
  // low in the read of pair 31 and resets the front end at the end of the gap cycle.
  localparam int unsigned CV_GAP_RESET_PAIR = RO_PAIRS - 2;

  typedef enum int unsigned {
    CV_STOP,
    CV_READS,
    CV_GAP
  } cover_point_e;

  task test_ro_cover();
    env.command_limit = RO_COMMAND_LIMIT;
    fork
      watch_ro();
    join_none
    env.wait_wipe();
    ro_timing(PWR_OFF_RESET);
    use_ro_device(0);
    set_base(RO_BASE);
    load_record("nvm");
    env.select_source(1'b1, RO_GATE_MIN);
    ro_checked("ref");

    // Zeroize in the stop wait of a reconstruct, the write started in the gate's last
    // cycle, and in the gap between two measurements of an enroll
    cover_zeroize("zs", OP_RECONSTRUCT, CV_STOP_MEASURE, 1 << RO_GATE_MIN, -1, CV_STOP);
    cover_zeroize("zm", OP_ENROLL, CV_GAP_MEASURE, 0, CV_GAP_ZEROIZE_PAIR, CV_GAP);

    // Reset from the first cycle of the stop wait, from the read after pair 12 and
    // from the read of pair 31 of an enroll measurement
    cover_reset("rs", OP_RECONSTRUCT, CV_STOP_MEASURE, 1 << RO_GATE_MIN, -1, CV_STOP);
    cover_reset("rd", OP_RECONSTRUCT, CV_READ_MEASURE, 0, CV_READ_PAIR, CV_READS);
    cover_reset("rm", OP_ENROLL, CV_GAP_MEASURE, 0, CV_GAP_RESET_PAIR, CV_GAP);

    // Readouts that fail the bias test alone and the stuck-word test alone
    ro_timing(PWR_OFF_RESET);
    env.select_source(1'b1, RO_GATE_MIN);
    use_ro_device(1);
    ro_command("bias", OP_RECONSTRUCT);
    check_alert_irq("bias", RECOV_HEALTH);
    use_ro_device(2);
    ro_command("stuck", OP_RECONSTRUCT);
    check_alert_irq("stuck", RECOV_HEALTH);

    // An acknowledge that stays high, with an off-time longer than the wipe after the result
    use_ro_device(0);
    ro_timing(RO_LONG_OFF);
    ro_ack_hold("hold");
  endtask

  // Check at the port that the abort came at its point: after a full gate and before
  // any read of it, one pair after the sampled read, or after the read of pair 31
  // with no later gate
  task automatic cover_abort_point(string run, int unsigned gate, int pair, cover_point_e point);
    int unsigned full_gate = 1 << RO_GATE_MIN;
    $display("[%0d] %s: aborted at gate %0d after %0d gate cycles, last pair read %0d", ctl.cycle,
             run, ro_gates, ro_gate_cycles, ro_last_pair);
    igp_check::equal({run, ": gates at the port"}, ro_gates, gate);
    case (point)
      CV_STOP: begin
        igp_check::equal({run, ": cycles of the aborted gate"}, ro_gate_cycles, full_gate);
        igp_check::equal({run, ": pairs read after the gate"}, ro_last_pair, -1);
      end
      CV_READS: igp_check::equal({run, ": last pair read"}, ro_last_pair, pair + 1);
      default: igp_check::equal({run, ": last pair read"}, ro_last_pair, int'(CV_LAST_PAIR));
    endcase
  endtask

  task automatic cover_zeroize(string prefix, logic [3:0] opcode, int unsigned measure,
                               int unsigned gate_cycles, int pair, cover_point_e point);
    string run = {prefix, ".run"};
    int unsigned write_cycle;
    int unsigned gate;
    ro_timing(RO_LONG_OFF);
    ro_run_to(run, opcode, measure, gate_cycles, pair);
    gate = ro_gates;

    // Watch the port from the zeroize until its outcome is checked
    ro_zeroize_seen = 1'b0;
    ro_zeroize_active = 0;
    ro_zeroize_watch = 1'b1;
    env.ro.note_abort();
    zeroize(write_cycle);
    @(ro_sampled);
    $display("[%0d] %s: zeroize written in cycle %0d", ctl.cycle, run, ro_zeroize_cycle);
    zeroize_outcome(run, 1);
    igp_check::equal({run, ": RO power request"}, env.ro.vif.pwr_req, 1'b0);
    while (env.ro.vif.pwr_ack !== 1'b0) @(posedge ctl.clk);
    @(ro_sampled);
    ro_zeroize_watch = 1'b0;
    igp_check::require({run, ": ready cycle of the ZEROIZE write seen"}, ro_zeroize_seen);
    igp_check::equal($sformatf("%s: cycles with the RO port active from cycle %0d of the zeroize",
                               run, ZEROIZE_STOP_CYCLE), ro_zeroize_active, 0);
    cover_abort_point(run, gate, pair, point);
    igp_check::equal({run, ": PUF SRAM power-ups"}, env.puf.powerups, cmd_puf_powerups);
    ro_after_abort({prefix, ".after"}, ro_ack_fall_cycle, RO_LONG_OFF);
  endtask

  task automatic cover_reset(string prefix, logic [3:0] opcode, int unsigned measure,
                             int unsigned gate_cycles, int pair, cover_point_e point);
    string run = {prefix, ".run"};
    int unsigned reset_active = ro_reset_active;
    int unsigned gate;
    ro_timing(RO_LONG_OFF);
    ro_run_to(run, opcode, measure, gate_cycles, pair);
    gate = ro_gates;
    reset_release(RO_RESET_HOLD);
    apb.read_check({run, ": STATUS in the first cycle after reset"}, REG_STATUS, RO_STATUS_RESET);
    igp_check::equal({run, ": cycles with the RO port active after the first reset edge"},
                     ro_reset_active, reset_active);
    igp_check::require($sformatf("%s: RO request fell in cycle %0d, reset from cycle %0d", run,
                                 ro_fall_cycle, ro_reset_start_cycle),
                       ro_fall_cycle > ro_reset_start_cycle &&
                       ro_fall_cycle <= ro_reset_start_cycle + 1);
    cover_abort_point(run, gate, pair, point);

    // Reset values, then the reconstruct with the long off-time written again
    env.wait_wipe();
    check_ro_registers({run, ": after reset"}, "reset");
    ro_timing(RO_LONG_OFF);
    env.select_source(1'b1, RO_GATE_MIN);
    while (env.ro.vif.pwr_ack !== 1'b0) @(posedge ctl.clk);
    @(ro_sampled);
    ro_after_abort({prefix, ".after"}, ro_ack_fall_cycle > ro_reset_end_cycle ?
                   ro_ack_fall_cycle : ro_reset_end_cycle, RO_LONG_OFF);
  endtask

  // An acknowledge held high after the request falls ends the readout with ERR_POWER
  // once PWR_TIMEOUT cycles have passed, and the next reconstruct waits for the off-time
  task automatic ro_ack_hold(string name);
    int unsigned waited;
    env.ro.ack_hold = 1'b1;
    ro_command(name, OP_RECONSTRUCT);
    waited = env.irq_rise_cycle - env.ro.req_fall_cycle;
    $display("[%0d] %s: result %0d cycles after the RO request fell, timeout %0d", ctl.cycle, name,
             waited, RO_TIMEOUT);
    igp_check::require($sformatf("%s: result %0d cycles after the RO request fell", name, waited),
                       waited >= RO_TIMEOUT && waited <= RO_TIMEOUT + RO_TIMEOUT_SLACK);
    igp_check::equal({name, ": RO acknowledge at the result"}, env.ro.vif.pwr_ack, 1'b1);
    igp_check::equal({name, ": RO measurements"}, env.ro.measures.size(),
                     cmd_measure + SPEC_RO_GROUPS);
    check_alert_irq(name, RECOV_POWER);
    env.ro.ack_hold = 1'b0;
    while (env.ro.vif.pwr_ack !== 1'b0) @(posedge ctl.clk);
    @(ro_sampled);
    ro_after_abort({name, ".after"}, ro_ack_fall_cycle, ro_off);
    apb.read_check({name, ".after: ALERT_CAUSE"}, REG_ALERT_CAUSE, 32'h0);
  endtask
