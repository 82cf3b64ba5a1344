// Ring-oscillator tests

  localparam int unsigned RO_COMMAND_LIMIT = 4_000_000;
  localparam int unsigned RO_WAIT_LIMIT = 4_000_000;
  localparam logic [31:0] RO_BASE = 32'h0004_0000;
  localparam logic [31:0] SRAM_BASE = 32'h0005_0000;
  localparam int unsigned RO_SETTLE = 16;
  localparam int unsigned RO_TIMEOUT = 1000;
  localparam int unsigned RO_TIMEOUT_SLACK = 8;

  // Off-time of the abort cases, longer than the wipe of a zeroize so that the
  // command after it waits for the RO domain
  localparam int unsigned RO_LONG_OFF = 2000;

  // Abort points: measurement, cycles into its gate or pair read
  localparam int unsigned ZG_MEASURE = 40;
  localparam int unsigned ZG_GATE_CYCLES = 500;
  localparam int unsigned ZR_MEASURE = 70;
  localparam int unsigned ZR_PAIR = 17;
  localparam int unsigned ZE_MEASURE = 3 * RO_MEASURES + 5;
  localparam int unsigned ZE_GATE_CYCLES = 200;
  localparam int unsigned RG_MEASURE = 60;
  localparam int unsigned RG_GATE_CYCLES = 1000;
  localparam int unsigned RR_MEASURE = 85;
  localparam int unsigned RR_PAIR = 31;
  localparam int unsigned RO_RESET_HOLD = 4;
  localparam logic [31:0] RO_STATUS_RESET = 32'h0000_0400;

  localparam logic [11:0] RO_ADDR[5] = '{
      REG_RO_CTRL,
      REG_RO_THRESH_LO,
      REG_RO_THRESH_HI,
      REG_RO_WINDOW_MIN,
      REG_RO_WINDOW_MAX
  };
  localparam string RO_REG_NAME[5] = '{
      "ctrl",
      "thresh_lo",
      "thresh_hi",
      "window_min",
      "window_max"
  };

  // RO port record, refreshed at every clock edge with the cycle sampled at the edge
  event ro_sampled;
  int unsigned ro_rises = 0;
  int unsigned ro_rise_cycle = 0;
  int unsigned ro_fall_cycle = 0;
  int unsigned ro_ack_fall_cycle = 0;
  int unsigned ro_reset_start_cycle = 0;
  int unsigned ro_reset_end_cycle = 0;
  int unsigned ro_off = PWR_OFF_RESET;
  int unsigned ro_gates = 0;
  int unsigned ro_gate_cycles = 0;
  int ro_last_pair = -1;
  int unsigned ro_last_read_cycle = 0;
  int unsigned ro_zeroize_cycle = 0;
  bit ro_zeroize_seen = 1'b0;
  bit ro_zeroize_watch = 1'b0;
  int unsigned ro_zeroize_active = 0;
  int unsigned ro_reset_active = 0;
  int unsigned ro_entropy_cycle[$];

  // Pre-command state of the running RO command
  int unsigned cmd_power_cycle = 0;
  int unsigned cmd_measure = 0;
  int unsigned cmd_puf_powerups = 0;
  int unsigned cmd_entropy = 0;
  int unsigned cmd_entropy_index = 0;
  int unsigned cmd_beats = 0;

  // Watch the RO port, the entropy transfers and the ZEROIZE writes
  task automatic watch_ro();
    virtual igp_ro_if vif = env.ro.vif;
    virtual igp_apb_if bus = apb.vif;
    virtual igp_ent_if source = env.ent.vif;
    logic request_before = 1'b0;
    logic ack_before = 1'b0;
    logic run_before = 1'b0;
    bit in_reset = 1'b1;
    bit active;
    int unsigned cycle;
    forever begin
      @(posedge ctl.clk);
      cycle = ctl.cycle;
      active = vif.pwr_req !== 1'b0 || vif.run !== 1'b0 || vif.cs !== 1'b0 || vif.group !== '0 ||
          vif.pair !== '0;

      // Reset restarts the off-time, and the port is quiet after the first reset edge
      if (in_reset && active) ro_reset_active++;
      if (ctl.rst_n !== 1'b1) begin
        if (!in_reset) ro_reset_start_cycle = cycle;
        in_reset = 1'b1;
        ro_off = PWR_OFF_RESET;
      end else if (in_reset) begin
        in_reset = 1'b0;
        ro_reset_end_cycle = cycle;
      end

      if (bus.psel === 1'b1 && bus.penable === 1'b1 && bus.pready === 1'b1 &&
          bus.pwrite === 1'b1 && bus.paddr == REG_ZEROIZE) begin
        ro_zeroize_cycle = cycle;
        ro_zeroize_seen = 1'b1;
      end
      if (ro_zeroize_watch && ro_zeroize_seen && cycle >= ro_zeroize_cycle + ZEROIZE_STOP_CYCLE &&
          active)
        ro_zeroize_active++;
      if (source.req === 1'b1 && source.ack === 1'b1) ro_entropy_cycle.push_back(cycle);

      // A rise lies PWR_OFF cycles after the last fall of the acknowledge and after reset
      if (vif.pwr_req === 1'b1 && request_before !== 1'b1) begin
        int unsigned off_start = (ro_ack_fall_cycle > ro_reset_end_cycle) ?
            ro_ack_fall_cycle : ro_reset_end_cycle;
        igp_check::require($sformatf("RO request rose %0d cycles after the acknowledge fell or reset ended, PWR_OFF is %0d",
                                     cycle - off_start, ro_off), cycle - off_start >= ro_off);
        ro_rises++;
        ro_rise_cycle = cycle;
      end
      if (vif.pwr_req !== 1'b1 && request_before === 1'b1) ro_fall_cycle = cycle;
      if (vif.pwr_ack !== 1'b1 && ack_before === 1'b1) ro_ack_fall_cycle = cycle;

      // Gates and reads
      if (vif.run === 1'b1 && run_before !== 1'b1) begin
        ro_gates++;
        ro_gate_cycles = 0;
        ro_last_pair = -1;
      end
      if (vif.run === 1'b1) ro_gate_cycles++;
      if (vif.cs === 1'b1) begin
        ro_last_pair = int'(vif.pair);
        ro_last_read_cycle = cycle;
      end
      request_before = vif.pwr_req;
      ack_before = vif.pwr_ack;
      run_before = vif.run;
      ->ro_sampled;
    end
  endtask

  // Shared steps

  task use_ro_device(int unsigned device);
    env.ro.load_freq($sformatf("ro%0d.hex", device));
    env.ro.sigma = 48'(exp.get($sformatf("rodev%0d.sigma", device)));
  endtask

  task automatic set_base(logic [31:0] base);
    env.wait_idle();
    env.nvm_base = base;
    apb.write(REG_NVM_BASE, base);
  endtask

  // Write PWR_SETTLE, PWR_OFF and PWR_TIMEOUT for both domains
  task automatic ro_timing(int unsigned off);
    env.configure(RO_SETTLE, off, RO_TIMEOUT);
    ro_off = off;
  endtask

  task automatic check_ro_registers(string what, string prefix);
    for (int unsigned r = 0; r < 5; r++)
      apb.read_check($sformatf("%s: RO register %s", what, RO_REG_NAME[r]), RO_ADDR[r],
                     exp.get({prefix, ".", RO_REG_NAME[r]}));
  endtask

  // Note the state before an enroll or reconstruct and push it
  task automatic ro_start(string name, logic [3:0] opcode);
    cmd_power_cycle = env.ro.power_cycles.size();
    cmd_measure = env.ro.measures.size();
    cmd_puf_powerups = env.puf.powerups;
    cmd_entropy = env.ent.delivered;
    cmd_entropy_index = ro_entropy_cycle.size();
    cmd_beats = env.nvm.log.size();
    decode_mark();
    env.use_readout(name);
    push_check(name, opcode, 3'd0, 4'd0, 4'd0, 1'b0);
  endtask

  // Wait for the result and check it against the model: status, vault, entropy
  // words and their order, the readout on the RO port and the record
  task automatic ro_finish(string name, logic [3:0] opcode);
    logic [31:0] result;
    logic [7:0] status = exp.get({name, ".status"});
    bit enroll = opcode == OP_ENROLL;
    env.wait_result(result);
    igp_check::equal({name, ": result valid"}, result[31], 1'b1);
    igp_check::equal({name, ": result opcode"}, result[11:8], opcode);
    igp_check::equal({name, ": result status"}, result[7:0], status);
    $display("[%0d] %s: RO %s status %02h", ctl.cycle, name, enroll ? "enroll" : "reconstruct",
             result[7:0]);
    if (!enroll) check_decode(name);
    else check_record_extent(name, cmd_beats, status == ST_OK);
    igp_check::equal({name, ": PUF SRAM power-ups"}, env.puf.powerups, cmd_puf_powerups);
    if (exp.has({name, ".entropy_used"}))
      igp_check::equal({name, ": entropy words"}, env.ent.delivered - cmd_entropy,
                       exp.get({name, ".entropy_used"}));
    env.check_vault(name, exp.get({name, ".vault"}));

    // The readout runs to its end whatever the data
    if (status != ST_ERR_POWER) begin
      env.ro.check_readout(name, cmd_power_cycle, enroll ? RO_MEASURES : 1);
      check_ro_entropy(name, enroll);
    end
    if (enroll && status == ST_OK) begin
      env.check_record(name, $sformatf("record%0d.hex", exp.get_int({name, ".record"})));
    end else if (enroll) begin
      int unsigned writes = 0;
      for (int unsigned i = cmd_beats; i < env.nvm.log.size(); i++)
        if (env.nvm.log[i].write) writes++;
      igp_check::equal({name, ": NVM writes"}, writes, 0);
    end
  endtask

  // The message and seed words come before the first gate, and tie word g after
  // the last read of the 16th measurement of group g
  task automatic check_ro_entropy(string name, bit enroll);
    int unsigned words = ro_entropy_cycle.size() - cmd_entropy_index;
    int unsigned first_run;
    int unsigned early = 0;
    int unsigned latest = 0;
    if (env.ro.power_cycles.size() <= cmd_power_cycle || words < DRAW_WORDS) begin
      igp_check::require($sformatf("%s: %0d entropy words and no RO readout to order", name, words),
                         1'b0);
      return;
    end
    first_run = env.ro.power_cycles[cmd_power_cycle].first_run;
    igp_check::require($sformatf("%s: entropy word %0d in cycle %0d, first gate in cycle %0d", name,
                                 DRAW_WORDS - 1, ro_entropy_cycle[cmd_entropy_index+DRAW_WORDS-1],
                                 first_run),
                       ro_entropy_cycle[cmd_entropy_index+DRAW_WORDS-1] < first_run);
    if (!enroll) return;
    igp_check::equal({name, ": entropy words seen at the port"}, words, DRAW_WORDS + SPEC_RO_GROUPS);
    for (int unsigned g = 0; g < SPEC_RO_GROUPS && DRAW_WORDS + g < words; g++) begin
      int unsigned drawn = ro_entropy_cycle[cmd_entropy_index+DRAW_WORDS+g];
      int unsigned last_read = env.ro.measures[cmd_measure+RO_MEASURES*g+RO_MEASURES-1].last_read;
      if (drawn <= last_read) early++;
      if (drawn - last_read > latest) latest = drawn - last_read;
    end
    $display("[%0d] %s: tie words drawn up to %0d cycles after the last read of their group",
             ctl.cycle, name, latest);
    igp_check::equal({name, ": tie words drawn before the last read of their group"}, early, 0);
  endtask

  task automatic ro_command(string name, logic [3:0] opcode);
    ro_start(name, opcode);
    ro_finish(name, opcode);
  endtask

  task automatic ro_checked(string name);
    ro_command(name, OP_RECONSTRUCT);
    do_derive({name, ".derive"});
    do_sideload({name, ".sideload"});
  endtask

  task automatic sram_checked(string name);
    int unsigned ro_powerups = env.ro.powerups;
    do_reconstruct(name);
    igp_check::equal({name, ": RO power-ups"}, env.ro.powerups, ro_powerups);
    do_derive({name, ".derive"});
    do_sideload({name, ".sideload"});
  endtask

  // Wait until the port shows a gate held for some cycles, or the read of a pair
  task automatic wait_ro_gate(string what, int unsigned gates, int unsigned cycles);
    int unsigned start = ctl.cycle;
    while (!(ro_gates == gates && ro_gate_cycles >= cycles && env.ro.vif.run === 1'b1)) begin
      @(ro_sampled);
      if (ro_gates > gates) $fatal(1, "%s: gate %0d ended early", what, gates);
      if (ctl.cycle - start > RO_WAIT_LIMIT) $fatal(1, "%s: gate %0d never seen", what, gates);
    end
    $display("[%0d] %s: gate %0d of group %0d high for %0d cycles", ctl.cycle, what, gates,
             env.ro.vif.group, ro_gate_cycles);
  endtask

  task automatic wait_ro_read(string what, int unsigned gates, int unsigned pair);
    int unsigned start = ctl.cycle;
    while (!(ro_gates == gates && ro_last_pair == int'(pair))) begin
      @(ro_sampled);
      if (ro_gates > gates) $fatal(1, "%s: reads of gate %0d ended early", what, gates);
      if (ctl.cycle - start > RO_WAIT_LIMIT)
        $fatal(1, "%s: read of pair %0d never seen", what, pair);
    end
    $display("[%0d] %s: pair %0d of gate %0d read", ctl.cycle, what, pair, gates);
  endtask

  // 1. RO enroll and reconstruct, mixed with SRAM commands, and the RO registers

  task test_ro();
    int unsigned rc_window;
    int unsigned first_beat;
    env.command_limit = RO_COMMAND_LIMIT;
    fork
      watch_ro();
    join_none
    start_device(0, RO_SETTLE, PWR_OFF_RESET);
    check_ro_registers("reset", "reset");
    use_ro_device(0);
    set_base(SRAM_BASE);
    load_record("sram");
    set_base(RO_BASE);

    // Enroll at the shortest gate, then reconstruct from its record
    env.select_source(1'b1, exp.get_int("en.gate"));
    ro_command("en", OP_ENROLL);
    $display("[%0d] en: %0d response bits decided by tie words in the model", ctl.cycle,
             exp.get_int("en.ties"));
    igp_check::require("en: the model's enroll has ties", exp.get_int("en.ties") > 0);
    first_beat = env.nvm.log.size();
    ro_checked("rc");
    rc_window = window_length("rc", first_beat);
    $display("[%0d] rc: window of %0d cycles", ctl.cycle, rc_window);

    // SRAM and RO commands alternating, each with its own record
    for (int unsigned i = 0; i < 4; i++) begin
      string name = $sformatf("alt%0d", i);
      bit ro_source = i % 2;
      env.select_source(ro_source, RO_GATE_MIN);
      set_base(ro_source ? RO_BASE : SRAM_BASE);
      if (ro_source) ro_checked(name);
      else sram_checked(name);
    end

    // The record of one source with the other one selected fails at its header
    env.select_source(1'b0, RO_GATE_MIN);
    set_base(RO_BASE);
    cross_source("x_sram", 1'b0, rc_window);
    env.select_source(1'b1, RO_GATE_MIN);
    set_base(SRAM_BASE);
    cross_source("x_ro", 1'b1, rc_window);
    set_base(RO_BASE);

    // Only the gate changed since the enroll
    for (int unsigned gate = RO_GATE_MAX; gate >= RO_GATE_MAX - 1; gate--) begin
      string name = $sformatf("g%0d", gate);
      igp_check::equal({name, ": gate of the model's reconstruct"}, exp.get_int({name, ".gate"}),
                       gate);
      env.select_source(1'b1, gate);
      ro_checked(name);
    end
    env.select_source(1'b1, RO_GATE_MIN);

    ro_busy_writes("busy");
    ro_gate_writes();
    ro_ack_never("never");
  endtask

  // A reconstruct whose record header names the other source
  task automatic cross_source(string name, bit ro_source, int unsigned ok_window);
    int unsigned ro_powerups = env.ro.powerups;
    int unsigned puf_powerups = env.puf.powerups;
    int unsigned waited;
    if (ro_source) begin
      ro_command(name, OP_RECONSTRUCT);
    end else begin
      do_reconstruct(name);
      igp_check::equal({name, ": RO power-ups"}, env.ro.powerups, ro_powerups);
      igp_check::equal({name, ": PUF SRAM power-ups"}, env.puf.powerups, puf_powerups + 1);
    end
    waited = env.irq_rise_cycle - env.nvm.last_read_cycle;
    $display("[%0d] %s: result %0d cycles after the last record beat, window %0d", ctl.cycle, name,
             waited, ok_window);
    igp_check::require($sformatf("%s: result %0d cycles after the last record beat, window %0d",
                                 name, waited, ok_window), waited < ok_window);
  endtask

  // Writes to every RO register while a reconstruct runs are refused
  task automatic ro_busy_writes(string name);
    logic slverr;
    ro_start(name, OP_RECONSTRUCT);
    wait_ro_gate(name, ro_gates + 1, 1);
    for (int unsigned r = 0; r < 5; r++) begin
      string write = $sformatf("%s.w%0d", name, r);
      logic [11:0] addr = 12'(exp.get_int({write, ".addr"}));
      env.write_ro(addr, exp.get({write, ".value"}), slverr);
      igp_check::equal($sformatf("%s: PSLVERR of the write to %03h while busy", name, addr), slverr,
                       1'b1);
    end
    check_ro_registers({name, ": after the refused writes"}, {name, ".before"});
    igp_check::equal({name, ": RO model gate"}, env.ro.gate, RO_GATE_MIN);
    ro_finish(name, OP_RECONSTRUCT);
    do_derive({name, ".derive"});
    do_sideload({name, ".sideload"});
  endtask

  // RO_CTRL writes with the gate outside 10 to 12 after the strobes are refused
  task automatic ro_gate_writes();
    int unsigned count = exp.get_int("gw.count");
    logic slverr;
    env.wait_idle();
    apb.read_check("gw: RO_CTRL before the writes", REG_RO_CTRL, exp.get("gw.start"));
    for (int unsigned i = 0; i < count; i++) begin
      string name = $sformatf("gw%0d", i);
      logic [31:0] value = exp.get({name, ".value"});
      logic [3:0] strobes = 4'(exp.get_int({name, ".strobes"}));
      env.write_ro(REG_RO_CTRL, value, slverr, strobes);
      $display("[%0d] %s: RO_CTRL written with %08h strobes %h, PSLVERR %0b", ctl.cycle, name,
               value, strobes, slverr);
      igp_check::equal({name, ": PSLVERR"}, slverr, exp.get({name, ".refused"}) != 0);
      apb.read_check({name, ": RO_CTRL after the write"}, REG_RO_CTRL, exp.get({name, ".after"}));
    end
    check_ro_registers("gw: after the writes", "gw.end");
  endtask

  // An RO acknowledge that never rises: ERR_POWER, the recoverable alert and no gate
  task automatic ro_ack_never(string name);
    int unsigned waited;
    int unsigned gates = ro_gates;
    env.select_source(1'b1, RO_GATE_MIN);
    env.ro.ack_never = 1'b1;
    ro_command(name, OP_RECONSTRUCT);
    waited = env.ro.req_fall_cycle - env.ro.req_rise_cycle;
    $display("[%0d] %s: RO request dropped after %0d cycles, timeout %0d", ctl.cycle, name, waited,
             RO_TIMEOUT);
    igp_check::require($sformatf("%s: RO request dropped after %0d cycles", name, waited),
                       waited >= RO_TIMEOUT && waited <= RO_TIMEOUT + RO_TIMEOUT_SLACK);
    igp_check::equal({name, ": RO power cycles"}, env.ro.power_cycles.size(), cmd_power_cycle + 1);
    igp_check::equal({name, ": RO measurements"}, env.ro.measures.size(), cmd_measure);
    igp_check::equal({name, ": gates at the port"}, ro_gates, gates);
    igp_check::equal({name, ": entropy words"}, env.ent.delivered - cmd_entropy, DRAW_WORDS);
    check_alert_irq(name, RECOV_POWER);
    env.ro.ack_never = 1'b0;
    ro_checked({name, ".after"});
    apb.read_check({name, ".after: ALERT_CAUSE"}, REG_ALERT_CAUSE, 32'h0);
  endtask

  // 2. Health failures of an RO enroll

  task test_ro_health();
    env.command_limit = RO_COMMAND_LIMIT;
    fork
      watch_ro();
    join_none
    env.wait_wipe();
    ro_timing(PWR_OFF_RESET);
    set_base(RO_BASE);
    env.select_source(1'b1, RO_GATE_MIN);
    ro_health_enroll("dead", 0);
    ro_health_enroll("sat", 1);
    ro_health_enroll("equal", 2);
    ro_health_limit("limit", 3);
  endtask

  // Enroll a healthy device with the class 0 limit lowered below its class 0 count
  task automatic ro_health_limit(string name, int unsigned device);
    logic slverr;
    logic [31:0] value = env.ro_ctrl;
    value[28:16] = 13'(exp.get_int({name, ".class0_max"}));
    env.wait_idle();
    env.write_ro(REG_RO_CTRL, value, slverr);
    igp_check::equal({name, ": PSLVERR of RO_CTRL"}, slverr, 1'b0);
    ro_health_enroll(name, device);
    value[28:16] = RO_CLASS0_MAX_RESET;
    env.wait_idle();
    env.write_ro(REG_RO_CTRL, value, slverr);
    igp_check::equal({name, ": PSLVERR of RO_CTRL restore"}, slverr, 1'b0);
  endtask

  task automatic ro_health_enroll(string name, int unsigned device);
    use_ro_device(device);
    igp_check::equal({name, ": gate of the model's enroll"}, exp.get_int({name, ".gate"}),
                     RO_GATE_MIN);
    ro_command(name, OP_ENROLL);
    if (exp.get({name, ".status"}) == ST_ERR_HEALTH) check_alert_irq(name, RECOV_HEALTH);
  endtask

  // 3. Zeroize and reset in the gates and count reads of RO commands

  task test_ro_abort();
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

    ro_abort_zeroize("zg", OP_RECONSTRUCT, ZG_MEASURE, ZG_GATE_CYCLES, -1);
    ro_abort_zeroize("zr", OP_RECONSTRUCT, ZR_MEASURE, 0, ZR_PAIR);
    ro_abort_zeroize("ze", OP_ENROLL, ZE_MEASURE, ZE_GATE_CYCLES, -1);
    ro_abort_reset("rg", RG_MEASURE, RG_GATE_CYCLES, -1);
    ro_abort_reset("rr", RR_MEASURE, 0, RR_PAIR);
  endtask

  // Start an RO command and wait for the abort point, a gate held for some cycles
  // or the read of a pair
  task automatic ro_run_to(string run, logic [3:0] opcode, int unsigned measure,
                           int unsigned gate_cycles, int pair);
    int unsigned gates = ro_gates + measure + 1;
    ro_start(run, opcode);
    if (pair < 0) wait_ro_gate(run, gates, gate_cycles);
    else wait_ro_read(run, gates, pair);
  endtask

  // The command after an abort waits for the RO off-time from the acknowledge fall
  task automatic ro_after_abort(string after, int unsigned ack_fall, int unsigned off);
    int unsigned rises = ro_rises;
    int unsigned entropy_index = ro_entropy_cycle.size();
    int unsigned ready;
    ro_checked(after);
    igp_check::equal({after, ": RO power-ups"}, ro_rises, rises + 1);
    ready = ro_entropy_cycle[entropy_index+DRAW_WORDS-1];
    $display("[%0d] %s: ready %0d cycles and RO request rose %0d cycles after the acknowledge fell, PWR_OFF %0d",
             ctl.cycle, after, ready - ack_fall, ro_rise_cycle - ack_fall, off);
    igp_check::require($sformatf("%s: RO request rose %0d cycles after the acknowledge fell", after,
                                 ro_rise_cycle - ack_fall), ro_rise_cycle - ack_fall >= off);
    igp_check::require($sformatf("%s: ready %0d cycles after the acknowledge fell, after the off-time",
                                 after, ready - ack_fall), ready - ack_fall < off);
  endtask

  task automatic ro_abort_zeroize(string prefix, logic [3:0] opcode, int unsigned measure,
                                  int unsigned gate_cycles, int pair);
    string run = {prefix, ".run"};
    int unsigned write_cycle;
    int unsigned ack_fall;
    ro_timing(RO_LONG_OFF);
    ro_run_to(run, opcode, measure, gate_cycles, pair);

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
    igp_check::require($sformatf("%s: RO request fell in cycle %0d, zeroize in cycle %0d", run,
                                 ro_fall_cycle, ro_zeroize_cycle),
                       ro_fall_cycle > ro_zeroize_cycle &&
                       ro_fall_cycle <= ro_zeroize_cycle + ZEROIZE_STOP_CYCLE);
    igp_check::equal({run, ": PUF SRAM power-ups"}, env.puf.powerups, cmd_puf_powerups);
    ack_fall = ro_ack_fall_cycle;
    ro_after_abort({prefix, ".after"}, ack_fall, RO_LONG_OFF);
  endtask

  task automatic ro_abort_reset(string prefix, int unsigned measure, int unsigned gate_cycles,
                                int pair);
    string run = {prefix, ".run"};
    int unsigned reset_active = ro_reset_active;
    ro_timing(RO_LONG_OFF);
    ro_run_to(run, OP_RECONSTRUCT, measure, gate_cycles, pair);
    reset_release(RO_RESET_HOLD);

    // One access in the first cycle after reset
    if (pair < 0)
      apb.read_check({run, ": RO_CTRL in the first cycle after reset"}, REG_RO_CTRL,
                     exp.get("reset.ctrl"));
    else
      apb.read_check({run, ": STATUS in the first cycle after reset"}, REG_STATUS,
                     RO_STATUS_RESET);
    $display("[%0d] %s: reset from cycle %0d to %0d, RO request fell in cycle %0d", ctl.cycle, run,
             ro_reset_start_cycle, ctl.reset_cycle, ro_fall_cycle);
    igp_check::equal({run, ": cycles with the RO port active after the first reset edge"},
                     ro_reset_active, reset_active);
    igp_check::require($sformatf("%s: RO request fell in cycle %0d, reset from cycle %0d", run,
                                 ro_fall_cycle, ro_reset_start_cycle),
                       ro_fall_cycle > ro_reset_start_cycle &&
                       ro_fall_cycle <= ro_reset_start_cycle + 1);

    // Reset values, then the reconstruct with the long off-time written again
    env.wait_wipe();
    check_ro_registers({run, ": after reset"}, "reset");
    apb.read_check({run, ": PWR_OFF after reset"}, REG_PWR_OFF, 32'(PWR_OFF_RESET));
    ro_timing(RO_LONG_OFF);
    $display("[%0d] %s: PWR_OFF %0d written %0d cycles after reset ended", ctl.cycle, run,
             RO_LONG_OFF, ctl.cycle - ro_reset_end_cycle);
    env.select_source(1'b1, RO_GATE_MIN);
    while (env.ro.vif.pwr_ack !== 1'b0) @(posedge ctl.clk);
    @(ro_sampled);
    ro_after_abort({prefix, ".after"}, ro_ack_fall_cycle > ro_reset_end_cycle ?
                   ro_ack_fall_cycle : ro_reset_end_cycle, RO_LONG_OFF);
  endtask
