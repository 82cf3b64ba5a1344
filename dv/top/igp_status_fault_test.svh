// Unit status fault test

  // Unit status forces that the testbench serves
  localparam int unsigned FAULT_STATUS_FORCE = 16;
  localparam int unsigned FAULT_STATUS_RELEASE = 17;
  localparam int unsigned UNIT_PUF = 1;
  localparam int unsigned UNIT_HELPER = 2;

  // Command steps in which a status is forced
  localparam int unsigned STEP_READOUT = 1;
  localparam int unsigned STEP_FETCH = 2;
  localparam int unsigned STEP_HEADER = 3;
  localparam int unsigned STEP_DIGEST = 4;
  localparam int unsigned STEP_TAG = 5;

  // Readout of an enroll whose PUF status is forced
  localparam int unsigned FAULT_READOUT = 5;

  // ALERT_CAUSE.fault and o_alert_fatal must be set by this many cycles after the
  // cycle in which RESULT first shows ERR_FAULT
  localparam int unsigned FAULT_ALERT_DELAY = 4;
  localparam logic [31:0] CAUSE_FAULT = 32'h0004_0000;
  localparam logic [31:0] CAUSE_FATAL = 32'h0007_0000;
  localparam logic [3:0] QUEUED_POLICY = 4'h4;
  localparam int unsigned STEP_WAIT_LIMIT = 400000;
  localparam int unsigned ZEROIZE_DONE_LIMIT = 10000;

  // First rise of o_alert_fatal since the test last cleared it
  int unsigned fatal_rise_cycle = 0;

  // Unit status codes outside the unit's own set post ERR_FAULT, which is fatal

  task test_status_fault();
    int unsigned faults = exp.get_int("faults");
    int unsigned lengths[$];
    fork
      watch_puf();
      note_fatal_rise();
    join_none
    start_device(0, ABORT_SETTLE, PWR_OFF_RESET);
    load_record("nvm");
    fault_checked_root("start", lengths);
    for (int unsigned i = 0; i < faults; i++) begin
      string name = $sformatf("sf%0d", i);
      status_fault(name, lengths);
      fault_checked_root({name, ".after"}, lengths);
    end
    check_pair_windows("status_fault", lengths);
  endtask

  // Note the first cycle in which o_alert_fatal is high
  task automatic note_fatal_rise();
    logic fatal_before = 1'b0;
    forever begin
      @(posedge ctl.clk);
      if (ctl.alert_fatal === 1'b1 && fatal_before !== 1'b1 && fatal_rise_cycle == 0)
        fatal_rise_cycle = ctl.cycle;
      fatal_before = ctl.alert_fatal;
    end
  endtask

  // Reconstruct, measure its window, fill slot 1 from the root and fetch it
  task automatic fault_checked_root(string name, ref int unsigned lengths[$]);
    int unsigned first = env.nvm.log.size();
    do_reconstruct(name);
    lengths.push_back(window_length(name, first));
    do_derive({name, ".derive"});
    do_sideload({name, ".sideload"});
  endtask

  // Wait until the command reaches the step in which the status is forced
  task automatic wait_fault_step(string run, int unsigned step, bit enroll, int unsigned powerups,
                                 int unsigned beats_before);
    int unsigned start = ctl.cycle;
    bit reached = 1'b0;
    int unsigned target = powerups + (enroll ? FAULT_READOUT : 1);
    while (!reached) begin
      case (step)
        STEP_READOUT: begin
          @(puf_sampled);
          reached = puf_powerups >= target;
        end
        STEP_FETCH: begin
          @(posedge ctl.clk);
          reached = env.nvm.log.size() > beats_before;
        end
        STEP_HEADER: begin
          @(posedge ctl.clk);
          reached = fault.kdf_last_lane === 1'b1;
        end
        STEP_DIGEST: begin
          @(posedge ctl.clk);
          reached = fault.keccak_lane === 1'b1 && fault.keccak_mode === KM_DIGEST;
        end
        STEP_TAG: begin
          @(posedge ctl.clk);
          reached = fault.keccak_mode === KM_HMAC;
        end
        default: $fatal(1, "%s: unknown step %0d", run, step);
      endcase
      if (!reached && ctl.irq === 1'b1) $fatal(1, "%s: result posted before step %0d", run, step);
      if (ctl.cycle - start > STEP_WAIT_LIMIT) $fatal(1, "%s: step %0d never reached", run, step);
    end
  endtask

  // Wait for zeroize_done and clear it, failing the test if it never comes
  task automatic wait_fault_zeroize(string run, int unsigned result_cycle);
    logic [31:0] data;
    do begin
      apb.read(REG_INTR_STATE, data);
    end while (!data[INTR_ZEROIZE_DONE] && ctl.cycle - result_cycle <= ZEROIZE_DONE_LIMIT);
    igp_check::require($sformatf("%s: zeroize_done within %0d cycles of the result", run,
                                 ZEROIZE_DONE_LIMIT), data[INTR_ZEROIZE_DONE]);
    $display("[%0d] %s: zeroize done %0d cycles after the result", ctl.cycle, run,
             ctl.cycle - result_cycle);
    apb.write(REG_INTR_STATE, 32'h1 << INTR_ZEROIZE_DONE);
  endtask

  // Force one unit's status in one step of a command with commands queued behind it,
  // then check the result, the fatal alert, the zeroize and the refused pushes, and
  // reset
  task automatic status_fault(string name, ref int unsigned lengths[$]);
    string run = {name, ".run"};
    int unsigned unit = exp.get_int({name, ".unit"});
    logic [3:0] code = 4'(exp.get_int({name, ".code"}));
    int unsigned step = exp.get_int({name, ".step"});
    int unsigned queued = exp.get_int({name, ".queued"});
    int unsigned refused = exp.get_int({name, ".refused"});
    bit enroll = exp.get({name, ".enroll"}) != 0;
    logic [3:0] opcode = enroll ? OP_ENROLL : OP_RECONSTRUCT;
    int unsigned entropy_before = env.ent.delivered;
    int unsigned beats_before = env.nvm.log.size();
    int unsigned powerups = puf_powerups;
    int unsigned start = ctl.cycle;
    int unsigned result_cycle;
    int unsigned writes = 0;
    logic [31:0] vault;
    logic [31:0] data;
    string unit_name = (unit == UNIT_PUF) ? "PUF" : "helper";

    // Push the command and the commands that wait behind it
    env.use_readout(run);
    fault.fatal_allowed = 1'b1;
    fatal_rise_cycle = 0;
    push_check(run, opcode, 3'd0, 4'd0, 4'd0, 1'b0);
    for (int unsigned q = 0; q < queued; q++)
      push_check($sformatf("%s: queued derive %0d", run, q), OP_DERIVE,
                 3'(exp.get_int($sformatf("%s.queued%0d.slot", name, q))), PARENT_ROOT,
                 QUEUED_POLICY, 1'b0);

    // Force the status once the step starts
    wait_fault_step(run, step, enroll, powerups, beats_before);
    fault.status_unit = unit;
    fault.status_code = code;
    request(FAULT_STATUS_FORCE);
    $display("[%0d] %s: %s status forced to %04b in step %0d", ctl.cycle, run, unit_name, code,
             step);

    // The result comes first and stays queued, the fault cause follows within four cycles
    while (ctl.irq !== 1'b1) begin
      @(posedge ctl.clk);
      if (ctl.cycle - start > env.command_limit) $fatal(1, "%s: no result", run);
    end
    result_cycle = ctl.cycle;
    env.puf.note_abort();
    wait_cycle(result_cycle + FAULT_ALERT_DELAY - APB_SAMPLE_DELAY);
    apb.read(REG_ALERT_CAUSE, data);
    request(FAULT_STATUS_RELEASE);
    $display("[%0d] %s: result shown in cycle %0d, ALERT_CAUSE %08h %0d cycles later, fatal alert in cycle %0d",
             ctl.cycle, run, result_cycle, data, FAULT_ALERT_DELAY, fatal_rise_cycle);
    igp_check::equal($sformatf("%s: ALERT_CAUSE.fault %0d cycles after the result", run,
                               FAULT_ALERT_DELAY), data & CAUSE_FAULT, CAUSE_FAULT);
    igp_check::require($sformatf("%s: o_alert_fatal rose in cycle %0d, result shown in cycle %0d",
                                 run, fatal_rise_cycle, result_cycle),
                       fatal_rise_cycle >= result_cycle &&
                       fatal_rise_cycle <= result_cycle + FAULT_ALERT_DELAY);
    if (step == STEP_DIGEST && !enroll) lengths.push_back(window_length(run, beats_before));

    // The fatal zeroize discards the queued commands and keeps the result
    wait_fault_zeroize(run, result_cycle);
    vault = exp.get({run, ".vault"});
    env.check_vault(run, vault);
    apb.read_check({run, ": SLOT_POLICY"}, REG_SLOT_POLICY, exp.get({run, ".policy"}));
    apb.read_check({run, ": DISCARDED"}, REG_DISCARDED, exp.get({name, ".discarded"}));
    apb.read_check({run, ": ALERT_CAUSE fatal causes"}, REG_ALERT_CAUSE, CAUSE_FAULT, CAUSE_FATAL);
    apb.read(REG_STATUS, data);
    igp_check::equal({run, ": STATUS.fatal"}, data[STATUS_FATAL], 1'b1);
    igp_check::equal({run, ": STATUS.root_valid"}, igp_regs::root_valid(data), vault[16]);
    igp_check::equal({run, ": STATUS.cmd_count"}, igp_regs::cmd_count(data), 0);
    igp_check::equal({run, ": STATUS.res_count"}, igp_regs::res_count(data), 1);
    pop_check(run, opcode, exp.get({run, ".status"}));
    apb.read(REG_RESULT, data);
    igp_check::equal({run, ": RESULT valid after the pop"}, data[31], 1'b0);
    $display("[%0d] %s: status %02h, %0d commands discarded", ctl.cycle, run,
             exp.get({run, ".status"}), queued);

    // Entropy up to the step, no record write
    igp_check::equal({run, ": entropy words"}, env.ent.delivered - entropy_before,
                     exp.get_int({run, ".entropy"}));
    for (int unsigned i = beats_before; i < env.nvm.log.size(); i++)
      if (env.nvm.log[i].write) writes++;
    igp_check::equal({run, ": NVM writes"}, writes, 0);

    // Every push is refused and no port gets a key until reset
    for (int unsigned i = 0; i < refused; i++) begin
      string push = $sformatf("%s.refused%0d", name, i);
      push_check(push, 4'(exp.get_int({push, ".opcode"})), 3'd1,
                 4'(exp.get_int({push, ".parent"})), QUEUED_POLICY, exp.get({push, ".refused"}) != 0);
    end
    apb.read(REG_STATUS, data);
    igp_check::equal({run, ": STATUS.cmd_count after the refused pushes"},
                     igp_regs::cmd_count(data), 0);
    env.check_no_keys(run);
    igp_check::equal({run, ": o_alert_fatal before reset"}, ctl.alert_fatal, 1'b1);

    // Reset clears the fatal alert
    env.reset();
    request(FAULT_CHECKS_ON);
    fault.fatal_allowed = 1'b0;
    igp_check::equal({run, ": o_alert_fatal after reset"}, ctl.alert_fatal, 1'b0);
    apb.read_check({run, ": ALERT_CAUSE after reset"}, REG_ALERT_CAUSE, 32'h0);
    env.wait_wipe();
    env.configure(ABORT_SETTLE, PWR_OFF_RESET);
  endtask
