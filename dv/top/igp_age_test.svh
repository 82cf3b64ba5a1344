// Anti-aging tests

  localparam int unsigned AGE_UPTAKE_LIMIT = 1024;
  localparam int unsigned AGE_SYNC_CYCLES = 3;
  localparam int unsigned AGE_TIMEOUT = 1000;
  localparam int unsigned AGE_BUSY_READ_WORDS = 20;

  // First read to last write of every passing or failing reconstruct readout
  int unsigned age_uptakes[$];

  task test_age();
    start_device(0, 16, PWR_OFF_RESET);

    // AGE_CTRL never written since reset
    age_command("en", OP_ENROLL, 1'b0);
    age_command("rc", OP_RECONSTRUCT, 1'b0);
    do_derive("rc.derive");
    do_sideload("rc.sideload");
    age_register();

    // Enable clear, a dwell and the longest dwell
    age_command("off", OP_RECONSTRUCT);
    do_derive("off.derive");
    do_sideload("off.sideload");
    age_command("dwell", OP_RECONSTRUCT);
    age_command("dwell_max", OP_RECONSTRUCT);
    do_derive("dwell_max.derive");
    do_sideload("dwell_max.sideload");

    age_busy("busy");

    // An all-zero array fails both health tests, one constant word the stuck test
    env.puf.mode = igp_puf_model::PUF_ZERO;
    age_command("zero", OP_RECONSTRUCT);
    check_alert_irq("zero", RECOV_HEALTH);
    env.puf.mode = igp_puf_model::PUF_STUCK;
    env.puf.stuck_word = exp.get("stuck.word");
    age_command("stuck", OP_ENROLL);
    check_alert_irq("stuck", RECOV_HEALTH);
    env.puf.mode = igp_puf_model::PUF_CELLS;

    age_command("after", OP_RECONSTRUCT);
    do_derive("after.derive");
    do_sideload("after.sideload");
    age_uptake_check();
  endtask

  // AGE_CTRL unlisted bits and byte strobes
  task age_register();
    logic slverr;
    logic [31:0] unused;
    apb.access(1'b1, env.AGE_CTRL_ADDR, 32'hffff_ffff, 4'hf, 3'b001, unused, slverr);
    igp_check::equal("AGE_CTRL written with every bit set: PSLVERR", slverr, 1'b0);
    env.puf.set_age(1'b1, 16'hffff);
    apb.read_check("AGE_CTRL written with every bit set", env.AGE_CTRL_ADDR, exp.get("reg.all_ones"));
    env.write_age(1'b0, 32'h00ab, slverr, 4'b0100);
    igp_check::equal("AGE_CTRL written with one strobe: PSLVERR", slverr, 1'b0);
    apb.read_check("AGE_CTRL written with one strobe", env.AGE_CTRL_ADDR, exp.get("reg.strobed"));
    age_configure("reg", 1'b1, 0);
    apb.read_check("AGE_CTRL restored", env.AGE_CTRL_ADDR, exp.get("reg.reset"));
  endtask

  // Write AGE_CTRL once the last command has ended
  task age_configure(string name, bit enable, int unsigned dwell);
    logic slverr;
    env.wait_idle();
    if (env.result_cycle != 0)
      $display("[%0d] %s: STATUS.busy clear %0d cycles after the last result", ctl.cycle, name,
               ctl.cycle - env.result_cycle);
    env.write_age(enable, dwell, slverr);
    igp_check::equal({name, ": PSLVERR of the AGE_CTRL write"}, slverr, 1'b0);
  endtask

  // Run one enroll or reconstruct with its AGE_CTRL, then check its readouts
  task automatic age_command(string name, logic [3:0] opcode, bit write_ctrl = 1'b1);
    int unsigned first_cycle = env.puf.power_cycles.size();
    int unsigned first_write = env.puf.writes.size();
    if (write_ctrl)
      age_configure(name, exp.get_int({name, ".age_enable"}) != 0,
                    exp.get_int({name, ".age_dwell"}));
    apb.read_check({name, ": AGE_CTRL"}, env.AGE_CTRL_ADDR, exp.get({name, ".age_ctrl"}));
    env.puf.clear_balance();
    if (opcode == OP_ENROLL) do_enroll(name);
    else do_reconstruct(name);
    age_readouts(name, opcode, first_cycle, first_write);
  endtask

  // Refused AGE_CTRL writes in the reads of one readout and in the dwell of another
  task automatic age_busy(string name);
    int unsigned first_cycle = env.puf.power_cycles.size();
    int unsigned first_write = env.puf.writes.size();
    logic [31:0] configured = exp.get({name, ".age_ctrl"});
    age_configure(name, 1'b1, exp.get_int({name, ".age_dwell"}));
    env.puf.clear_balance();
    fork
      do_enroll(name);
      begin
        age_refused({name, ": in readout 3"}, first_cycle + 3, 1'b0, {name, ".refused0"},
                    configured);
        age_refused({name, ": in the dwell of readout 8"}, first_cycle + 8, 1'b1,
                    {name, ".refused1"}, configured);
      end
    join
    age_readouts(name, OP_ENROLL, first_cycle, first_write);
    apb.read_check({name, ": AGE_CTRL after the enroll"}, env.AGE_CTRL_ADDR, configured);
  endtask

  // Wait for a point of one power cycle, then write AGE_CTRL and expect a refusal
  task automatic age_refused(string what, int unsigned power_cycle, bit in_dwell,
                             string value_name, logic [31:0] configured);
    logic [31:0] value = exp.get(value_name);
    logic [31:0] data;
    logic [31:0] unused;
    logic slverr;
    int unsigned start = ctl.cycle;
    forever begin
      @(posedge ctl.clk);
      if (ctl.cycle - start > env.command_limit) $fatal(1, "%s: point never reached", what);
      if (env.puf.power_cycles.size() < power_cycle) continue;
      if (env.puf.power_cycles[power_cycle-1].ended) continue;
      if (in_dwell && env.puf.power_cycles[power_cycle-1].writes == SPEC_PUF_WORDS) break;
      if (!in_dwell && env.puf.power_cycles[power_cycle-1].reads >= AGE_BUSY_READ_WORDS) break;
    end
    apb.read(REG_STATUS, data);
    igp_check::equal({what, ": STATUS.busy"}, igp_regs::busy(data), 1'b1);
    apb.access(1'b1, env.AGE_CTRL_ADDR, value, 4'hf, 3'b001, unused, slverr);
    igp_check::equal({what, ": PSLVERR of the AGE_CTRL write"}, slverr, 1'b1);
    apb.read_check({what, ": AGE_CTRL read back"}, env.AGE_CTRL_ADDR, configured);
    igp_check::require({what, ": still in the same power cycle"},
                       env.puf.power_cycles.size() == power_cycle &&
                       !env.puf.power_cycles[power_cycle-1].ended);
    $display("[%0d] %s: AGE_CTRL write of %08h refused", ctl.cycle, what, value);
  endtask

  // Check the power cycles and writes of one command against the model
  task automatic age_readouts(string name, logic [3:0] opcode, int unsigned first_cycle,
                              int unsigned first_write);
    bit enable = exp.get_int({name, ".age_enable"}) != 0;
    int unsigned dwell = exp.get_int({name, ".age_dwell"});
    int unsigned predicted = exp.get_int({name, ".readouts"});
    int unsigned readouts = env.puf.power_cycles.size() - first_cycle;
    int unsigned writes = env.puf.writes.size() - first_write;
    logic [7:0] addrs[$];
    logic [31:0] data[$];
    int unsigned wrong = 0;
    bit failed = exp.get({name, ".status"}) != ST_OK;

    // A failing enroll may stop after any readout
    if (failed && opcode == OP_ENROLL)
      igp_check::require($sformatf("%s: %0d readouts, 1 to %0d expected", name, readouts,
                                   predicted), readouts >= 1 && readouts <= predicted);
    else igp_check::equal({name, ": readouts"}, readouts, predicted);

    for (int unsigned i = 0; i < readouts; i++) begin
      igp_puf_model::power_cycle_t record = env.puf.power_cycles[first_cycle+i];
      string what = $sformatf("%s: readout %0d", name, i);
      int unsigned held = igp_puf_model::held_cycles(record);
      int unsigned uptake = record.last_write - record.first_read + 1;
      igp_check::require({what, ": ended normally"},
                         record.acknowledged && record.ended && !record.aborted);
      igp_check::require({what, ": fresh power-up state"}, !record.retained);
      igp_check::equal({what, ": reads"}, record.reads, SPEC_PUF_WORDS);
      if (enable) begin
        igp_check::equal({what, ": writes"}, record.writes, SPEC_PUF_WORDS);
        igp_check::equal({what, ": request cycles after the last write"},
                         record.req_fall - record.last_write - 1, held + dwell);
        igp_check::equal({what, ": request cycles"}, record.req_fall - record.req_rise,
                         2 * held + dwell);
        igp_check::require($sformatf("%s: first read to last write in %0d cycles", what, uptake),
                           uptake < AGE_UPTAKE_LIMIT);
        igp_check::require($sformatf("%s: H of %0d cycles", what, held),
                           held <= AGE_TIMEOUT + env.puf.settle + AGE_SYNC_CYCLES + uptake);
        if (opcode == OP_RECONSTRUCT) age_uptakes.push_back(uptake);
        if (i == 0)
          $display("[%0d] %s: H %0d, request high %0d cycles, dwell %0d", ctl.cycle, what, held,
                   record.req_fall - record.req_rise, dwell);
      end else begin
        igp_check::equal({what, ": writes"}, record.writes, 0);
        igp_check::equal({what, ": request fall after the last read"},
                         record.req_fall - record.last_read, igp_puf_model::READ_TO_FALL);
        $display("[%0d] %s: no write, request high %0d cycles", ctl.cycle, what,
                 record.req_fall - record.req_rise);
      end
    end

    // Every write in order, against the model's complement of each readout
    igp_read_writes($sformatf("writes%0d.hex", exp.get_int({name, ".writes"})), addrs, data);
    igp_check::equal({name, ": writes in the case file"}, addrs.size(),
                     exp.get_int({name, ".write_count"}));
    igp_check::equal({name, ": writes"}, writes,
                     (failed && opcode == OP_ENROLL) ? readouts * (enable ? SPEC_PUF_WORDS : 0) :
                     addrs.size());
    for (int unsigned k = 0; k < writes && k < addrs.size(); k++) begin
      igp_puf_model::write_t seen = env.puf.writes[first_write+k];
      int unsigned readout = enable ? k / SPEC_PUF_WORDS : 0;
      if (seen.addr !== addrs[k] || seen.data !== data[k] ||
          seen.power_cycle != first_cycle + readout) begin
        if (wrong < 8)
          $display("%s: write %0d in cycle %0d: expected word %0d data %08h in readout %0d, seen word %0d data %08h in readout %0d",
                   name, k, seen.cycle, addrs[k], data[k], readout, seen.addr, seen.data,
                   seen.power_cycle - first_cycle);
        wrong++;
      end
    end
    igp_check::equal({name, ": writes differing from the model"}, wrong, 0);

    // Balance of every cell, or none with the writes off
    if (enable) begin
      env.puf.check_balance(name);
      env.puf.check_balance_each(name);
    end else begin
      igp_check::equal({name, ": cells that never held their complement"},
                       env.puf.unbalanced_cells(), CELLS);
    end
    $display("[%0d] %s: %0d readouts, %0d writes checked", ctl.cycle, name, readouts, writes);
  endtask

  // A failing readout takes as long as a passing one
  task age_uptake_check();
    igp_check::require("age: reconstruct readouts measured", age_uptakes.size() > 0);
    foreach (age_uptakes[i])
      igp_check::equal($sformatf("age: reconstruct readout %0d, first read to last write", i),
                       age_uptakes[i], age_uptakes[0]);
    if (age_uptakes.size() > 0)
      $display("age: %0d reconstruct readouts of %0d cycles from first read to last write",
               age_uptakes.size(), age_uptakes[0]);
  endtask
