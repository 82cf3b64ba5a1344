// Power-switch acknowledges that the block did not ask for

  // The block takes each acknowledge through a two-flop synchronizer (PUF SRAM and
  // power switch, step 2), and the off-time counts cycles of the synchronized
  // acknowledge (Off-time). A request rising in cycle r after the port acknowledge is
  // first sampled low in cycle f therefore needs r - f >= PWR_OFF + ACK_SYNC_FLOPS.
  localparam int unsigned ACK_SYNC_FLOPS = 2;

  // Rising-acknowledge timeout of top_ack_late, and the slack of the request drop
  localparam int unsigned LATE_TIMEOUT = 200;
  localparam int unsigned LATE_DROP_SLACK = 8;

  function automatic string domain_name(bit ro_source);
    if (ro_source) return "RO";
    return "PUF";
  endfunction

  // Acknowledge edges of the running case, from the switch model
  function automatic int unsigned free_acks_of(bit ro_source);
    return ro_source ? env.ro.free_acks : env.puf.free_acks;
  endfunction

  function automatic int unsigned request_rise_of(bit ro_source);
    return ro_source ? env.ro.req_rise_cycle : env.puf.req_rise_cycle;
  endfunction

  function automatic int unsigned power_cycles_of(bit ro_source);
    return ro_source ? env.ro.power_cycles.size() : env.puf.power_cycles.size();
  endfunction

  // Wait until the block is idle and the off-time of the last fall of the acknowledge
  // is over, then for idle cycles more
  task automatic ack_idle(string name, bit ro_source, int unsigned idle);
    int unsigned fall = ro_source ? env.ro.ack_fall_cycle : env.puf.ack_fall_cycle;
    int unsigned off_end = fall + PWR_OFF_RESET + ACK_SYNC_FLOPS;
    int unsigned from;
    logic [31:0] status;
    igp_check::equal({name, ": i_cg_test_en"}, ctl.cg_test_en, 1'b0);
    env.wait_idle();
    wait_cycle(off_end + 1);
    from = ctl.cycle;
    env.cycles(idle);
    apb.read(REG_STATUS, status);
    igp_check::equal({name, ": STATUS.busy before the acknowledge"}, igp_regs::busy(status), 1'b0);
    igp_check::equal({name, ": PUF request before the acknowledge"}, env.puf.vif.pwr_req, 1'b0);
    igp_check::equal({name, ": RO request before the acknowledge"}, env.ro.vif.pwr_req, 1'b0);
    $display("[%0d] %s: block idle for %0d cycles, the off-time of the acknowledge fall in cycle %0d over in cycle %0d",
             ctl.cycle, name, ctl.cycle - from, fall, off_end);
  endtask

  // Run the reconstruct of a case and check that its request waited for the
  // off-time from the fall of the free acknowledge
  task automatic ack_reconstruct(string name, bit ro_source, int unsigned fall);
    int unsigned index = power_cycles_of(ro_source);
    int unsigned rise;
    if (ro_source) ro_command(name, OP_RECONSTRUCT);
    else do_reconstruct(name);
    if (power_cycles_of(ro_source) <= index) begin
      igp_check::require({name, ": request never rose"}, 1'b0);
      return;
    end
    rise = ro_source ? env.ro.power_cycles[index].req_rise : env.puf.power_cycles[index].req_rise;
    $display("[%0d] %s: %s request rose in cycle %0d, %0d cycles after the acknowledge fell, PWR_OFF %0d + %0d",
             ctl.cycle, name, domain_name(ro_source), rise, rise - fall, PWR_OFF_RESET,
             ACK_SYNC_FLOPS);
    igp_check::require($sformatf("%s: %s request rose %0d cycles after the acknowledge fell in cycle %0d, expected at least PWR_OFF %0d + %0d",
                                 name, domain_name(ro_source), rise - fall, fall, PWR_OFF_RESET,
                                 ACK_SYNC_FLOPS),
                       rise > fall && rise - fall >= PWR_OFF_RESET + ACK_SYNC_FLOPS);
    do_derive({name, ".derive"});
    do_sideload({name, ".sideload"});
  endtask

  // Source setup of the RO half of a test: RO device 0, its record, the source
  // selected at the shortest gate
  task automatic ack_ro_setup();
    env.command_limit = RO_COMMAND_LIMIT;
    use_ro_device(0);
    load_record("ronvm");
    env.select_source(1'b1, RO_GATE_MIN);
  endtask

  // 1. The acknowledge goes high by itself in an idle block

  task test_ack_glitch();
    fork
      watch_ro();
    join_none
    start_device(0);
    load_record("nvm");
    do_reconstruct("g.ref");
    for (int unsigned i = 0; i < exp.get_int("g.count"); i++)
      ack_glitch($sformatf("g%0d", i), 1'b0);
    ack_ro_setup();
    ro_command("rg.ref", OP_RECONSTRUCT);
    for (int unsigned i = 0; i < exp.get_int("rg.count"); i++)
      ack_glitch($sformatf("rg%0d", i), 1'b1);
  endtask

  task automatic ack_glitch(string name, bit ro_source);
    int unsigned idle = exp.get_int({name, ".idle"});
    int unsigned high = exp.get_int({name, ".high"});
    int unsigned fall;
    int unsigned rise_before = request_rise_of(ro_source);
    ack_idle(name, ro_source, idle);
    if (ro_source) env.ro.free_ack(high);
    else env.puf.free_ack(high);
    fall = ro_source ? env.ro.free_fall_cycle : env.puf.free_fall_cycle;
    igp_check::equal({name, ": edges with the acknowledge high"},
                     fall - (ro_source ? env.ro.free_rise_cycle : env.puf.free_rise_cycle), high);
    igp_check::equal({name, ": no request during the acknowledge"}, request_rise_of(ro_source),
                     rise_before);
    $display("[%0d] %s: %s acknowledge high for %0d cycles, first sampled low in cycle %0d, reconstruct pushed",
             ctl.cycle, name, domain_name(ro_source), high, fall);
    ack_reconstruct({name, ".run"}, ro_source, fall);
  endtask

  // 2. The acknowledge comes after the rising timeout has dropped the request

  task test_ack_late();
    fork
      watch_ro();
    join_none
    start_device(0, 16, PWR_OFF_RESET);
    apb.write(REG_PWR_TIMEOUT, LATE_TIMEOUT);
    load_record("nvm");
    for (int unsigned i = 0; i < exp.get_int("l.count"); i++)
      ack_late($sformatf("l%0d", i), 1'b0);
    ack_ro_setup();
    for (int unsigned i = 0; i < exp.get_int("rl.count"); i++)
      ack_late($sformatf("rl%0d", i), 1'b1);
  endtask

  task automatic ack_late(string name, bit ro_source);
    int unsigned late = exp.get_int({name, ".late"});
    int unsigned high = exp.get_int({name, ".high"});
    string fail = {name, ".fail"};
    int unsigned frees = free_acks_of(ro_source);
    int unsigned request_rise;
    int unsigned request_fall;
    int unsigned ack_rise;
    int unsigned fall;
    ack_idle(name, ro_source, 0);
    if (ro_source) begin
      env.ro.late_cycles = late;
      env.ro.late_hold = high;
      ro_command(fail, OP_RECONSTRUCT);
    end else begin
      env.puf.late_cycles = late;
      env.puf.late_hold = high;
      do_reconstruct(fail);
    end
    request_rise = request_rise_of(ro_source);
    request_fall = ro_source ? env.ro.req_fall_cycle : env.puf.req_fall_cycle;
    $display("[%0d] %s: request high from cycle %0d to %0d, timeout %0d", ctl.cycle, fail,
             request_rise, request_fall, LATE_TIMEOUT);
    igp_check::require($sformatf("%s: request dropped after %0d cycles, timeout %0d", fail,
                                 request_fall - request_rise, LATE_TIMEOUT),
                       request_fall - request_rise >= LATE_TIMEOUT &&
                       request_fall - request_rise <= LATE_TIMEOUT + LATE_DROP_SLACK);
    check_alert_irq(fail, RECOV_POWER);

    // The late acknowledge rises after the off-time of the drop and falls in cycle f.
    // The model's free_done event comes at the edge that ends f.
    if (free_acks_of(ro_source) == frees) begin
      if (ro_source) @(env.ro.free_done);
      else @(env.puf.free_done);
    end
    ack_rise = ro_source ? env.ro.free_rise_cycle : env.puf.free_rise_cycle;
    fall = ro_source ? env.ro.free_fall_cycle : env.puf.free_fall_cycle;
    igp_check::equal({name, ": acknowledge cycles after the request rose"}, ack_rise - request_rise,
                     late);
    igp_check::equal({name, ": edges with the acknowledge high"}, fall - ack_rise, high);
    igp_check::require($sformatf("%s: acknowledge rose in cycle %0d, request fell in cycle %0d, off-time %0d + %0d",
                                 name, ack_rise, request_fall, PWR_OFF_RESET, ACK_SYNC_FLOPS),
                       ack_rise > request_fall &&
                       ack_rise - request_fall > PWR_OFF_RESET + ACK_SYNC_FLOPS);
    igp_check::equal({name, ": request low while the acknowledge is high"},
                     request_rise_of(ro_source), request_rise);
    $display("[%0d] %s: %s acknowledge high from cycle %0d (%0d after the request rose, %0d after it fell) to %0d, reconstruct pushed",
             ctl.cycle, name, domain_name(ro_source), ack_rise, ack_rise - request_rise,
             ack_rise - request_fall, fall);
    ack_reconstruct({name, ".run"}, ro_source, fall);
  endtask
