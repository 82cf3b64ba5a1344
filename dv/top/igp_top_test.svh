// Top-level tests, one task per +test name

class igp_top_test;
  localparam int unsigned KIND_DERIVE = 1;
  localparam int unsigned KIND_SIDELOAD = 2;
  localparam int unsigned KIND_LOCK = 3;
  localparam int unsigned KIND_RECONSTRUCT = 4;
  localparam int unsigned KIND_ENROLL = 5;
  localparam int unsigned KIND_VAULT = 6;
  localparam int unsigned KIND_FLIP = 7;
  localparam int unsigned KIND_DEVICE = 8;
  localparam int unsigned ZEROIZE_CLEAR_LIMIT = 64;
  localparam int unsigned FAULT_VAULT_STATE = 1;
  localparam int unsigned FAULT_DISPATCH_COPY = 2;
  localparam int unsigned FAULT_VAULT_COPY = 3;
  localparam int unsigned FAULT_COUNT_ROWS = 4;
  localparam int unsigned STATUS_FATAL = 11;
  localparam logic [31:0] CAUSE_RECOV = 32'h0000_000f;
  localparam logic [31:0] CAUSE_FSM = 32'h1 << (16 + FATAL_FSM);
  localparam logic [31:0] CAUSE_MISMATCH = 32'h1 << (16 + FATAL_MISMATCH);
  localparam logic [31:0] CAUSE_SIDELOAD = 32'h1 << RECOV_SIDELOAD;
  localparam int unsigned WIPE_WATCH_LIMIT = 5000;
  localparam logic [11:0] UNMAPPED_ADDR = 12'h054;

  // Entropy words of a reconstruct, and of an enroll with its tie words
  localparam int unsigned DRAW_WORDS = MSG_WORDS + SEED_WORDS + KS_SEED_WORDS;
  localparam int unsigned ENROLL_WORDS = DRAW_WORDS + SPEC_PUF_WORDS;

  igp_env env;
  igp_apb_driver apb;
  igp_expect exp;
  virtual igp_ctl_if ctl;
  virtual igp_fault_if fault;

  // Per-cycle watch of the fault test
  bit watch_on = 1'b0;
  int unsigned watch_start = 0;
  int unsigned watch_keys = 0;
  int unsigned watch_fatal_rise = 0;
  int unsigned watch_fatal_low = 0;
  int unsigned watch_wipe_end = 0;
  int unsigned watch_active = 0;
  int unsigned watch_early = 0;

  function new(igp_env env);
    this.env = env;
    this.apb = env.apb;
    this.exp = env.exp;
    this.ctl = env.ctl;
  endfunction

  task run(string name);
    string expect_file;
    string entropy_file;
    if (!$value$plusargs("expect=%s", expect_file)) expect_file = "expect.txt";
    if (!$value$plusargs("entropy=%s", entropy_file)) entropy_file = "entropy.hex";
    exp.load(expect_file);
    igp_spec::window_cycles = exp.get_int("spec.window_cycles");
    $display("window of the specification: %0d cycles", igp_spec::window_cycles);
    env.ent.load(entropy_file);
    $display("[%0d] test %s starts", ctl.cycle, name);
    env.reset();
    if ($test$plusargs("idle_clocks")) fault.clock_watch = 1'b1;
    if ($test$plusargs("mask_watch")) begin
      fork
        watch_kdf_end();
        watch_stream_frozen();
      join_none
    end
    case (name)
      "enroll": test_enroll();
      "reconstruct": test_reconstruct();
      "flip": test_flip();
      "health": test_health();
      "power": test_power();
      "bus": test_bus();
      "window": test_window();
      "zeroize": test_zeroize();
      "wipe": test_wipe();
      "zeroize_steps": test_zeroize_steps();
      "reset": test_reset();
      "policy": test_policy();
      "agree": test_agree();
      "backtoback": test_backtoback();
      "fault": test_fault();
      "age": test_age();
      "age_abort": test_age_abort();
      "status_fault": test_status_fault();
      "ro_agree": test_ro_agree();
      "ro": test_ro();
      "ro_health": test_ro_health();
      "ro_abort": test_ro_abort();
      "ro_cover": test_ro_cover();
      "pair_fault": test_pair_fault();
      "pair_idle": test_pair_idle();
      "window_code": test_window_code();
      "window_done": test_window_done();
      "status_flip": test_status_flip();
      "reset_mid": test_reset_mid();
      "ro_reset_mid": test_ro_reset_mid();
      "reset_decode": test_reset_decode();
      "window_count": test_window_count();
      "mask_zero": test_mask_zero();
      "derive_seed": test_derive_seed();
      "derive_leak": test_derive_leak();
      "derive_refresh": test_derive_refresh();
      "gc_agree": test_gc_agree();
      "decode_abort": test_decode_abort();
      "keystream": test_keystream();
      "keystream_end": test_keystream_end();
      "measure": test_measure();
      "attest_key": test_attest_key();
      "attest_sign": test_attest_sign();
      "attest_fault": test_attest_fault("attest_fault");
      "attest_fault_alu": test_attest_fault("attest_fault_alu");
      "attest_zeroize": test_attest_zeroize();
      "attest_reset": test_attest_reset();
      "attest_long": test_attest_long();
      "zeroize_sideload": test_zeroize_sideload();
      "ack_glitch": test_ack_glitch();
      "ack_late": test_ack_late();
      default: $fatal(1, "unknown test %s", name);
    endcase
    if (fault.clock_watch === 1'b1) check_idle_clocks();
    $display("decode checks: %0d windows, %0d fetched records and %0d trial flag sets checked",
             windows_checked, fetches_checked, decodes_checked);
    if (decodes_skipped != 0)
      $display("decode checks: record and trial flags of %0d reconstructs skipped on a netlist",
               decodes_skipped);
    $display("sideload: %0d acknowledges checked, %0d of them lone, longest wait %0d others",
             env.sl_acks_checked, env.sl_lone_checked, env.sl_longest_wait);
    igp_check::equal("mismatches", igp_check::errors, 0);
    $display("[%0d] test %s done", ctl.cycle, name);
  endtask

  // Shared steps

  task start_device(int unsigned device, int unsigned settle = 16,
                    int unsigned off = PWR_OFF_RESET);
    env.wait_wipe();
    env.configure(settle, off);
    use_device(device);
  endtask

  task use_device(int unsigned device);
    env.puf.mode = igp_puf_model::PUF_CELLS;
    env.puf.load_prob($sformatf("prob%0d.hex", device));
  endtask

  task load_record(string name);
    env.load_record($sformatf("record%0d.hex", exp.get_int({name, ".record"})));
  endtask

  task run_steps(string list);
    int unsigned count = exp.get_int({list, ".count"});
    for (int unsigned i = 0; i < count; i++) run_step($sformatf("%s.%0d", list, i));
  endtask

  task run_step(string name);
    case (exp.get_int({name, ".kind"}))
      KIND_DERIVE: do_derive(name);
      KIND_SIDELOAD: do_sideload(name);
      KIND_LOCK: begin
        logic [31:0] result;
        env.command(name, OP_LOCK, 3'd0, 4'd0, 4'd0, exp.get({name, ".status"}), result);
      end
      KIND_RECONSTRUCT: do_reconstruct(name);
      KIND_ENROLL: do_enroll(name);
      KIND_VAULT: begin
        env.check_vault(name, exp.get({name, ".vault"}));
        apb.read_check({name, ": SLOT_POLICY"}, REG_SLOT_POLICY, exp.get({name, ".policy"}));
      end
      KIND_FLIP: env.nvm.flip_bit(env.nvm_base, exp.get_int({name, ".word"}),
                                  exp.get_int({name, ".bit"}));
      KIND_DEVICE: use_device(exp.get_int({name, ".device"}));
      default: $fatal(1, "step %s has an unknown kind", name);
    endcase
  endtask

  task do_derive(string name);
    int unsigned entropy_before = env.ent.delivered;
    if (exp.has({name, ".entropy_at"})) env.ent.seek(exp.get_int({name, ".entropy_at"}));
    env.derive(name, 3'(exp.get_int({name, ".slot"})), 4'(exp.get_int({name, ".parent"})),
               4'(exp.get_int({name, ".policy"})), exp.get({name, ".label"}),
               exp.get({name, ".status"}));
    if (exp.has({name, ".entropy_used"}))
      igp_check::equal({name, ": entropy words"}, env.ent.delivered - entropy_before,
                       exp.get({name, ".entropy_used"}));
  endtask

  task do_sideload(string name);
    int unsigned port = exp.get_int({name, ".port"});
    logic err = exp.get({name, ".err"}) != 0;
    env.engine[port].fetch_check(name, 3'(exp.get_int({name, ".slot"})), err,
                                 exp.get({name, ".key"}), 3);
    if (err) env.check_alert(name, RECOV_SIDELOAD);
  endtask

  task do_reconstruct(string name);
    int unsigned entropy_before = env.ent.delivered;
    int unsigned kdf_before = kdf_ends;
    logic [7:0] status = exp.get({name, ".status"});
    decode_mark();
    env.use_readout(name);
    if (exp.has({name, ".readout"})) use_fixed_readout(exp.get_int({name, ".readout"}));
    env.reconstruct(name, status);
    check_decode(name);
    check_kdf_ends(name, kdf_before, status);
    if (status == ST_OK || status == ST_ERR_LOCKED)
      igp_check::equal({name, ": entropy words"}, env.ent.delivered - entropy_before,
                       (status == ST_OK) ? DRAW_WORDS : 0);
    env.check_vault(name, exp.get({name, ".vault"}));
  endtask

  task do_enroll(string name);
    int unsigned entropy_before = env.ent.delivered;
    int unsigned powerups = env.puf.powerups;
    int unsigned kdf_before = kdf_ends;
    int unsigned first = env.nvm.log.size();
    logic [7:0] status = exp.get({name, ".status"});
    env.use_readout(name);
    env.enroll(name, status);
    check_record_extent(name, first, status == ST_OK);
    check_kdf_ends(name, kdf_before, status);
    if (status == ST_OK || status == ST_ERR_LOCKED)
      igp_check::equal({name, ": entropy words"}, env.ent.delivered - entropy_before,
                       exp.get({name, ".entropy_used"}));
    if (status == ST_OK) begin
      igp_check::equal({name, ": power-ups"}, env.puf.powerups - powerups, READOUTS);
      env.check_record(name, $sformatf("record%0d.hex", exp.get_int({name, ".record"})));
    end
  endtask

  // The SRAM model returns a fixed readout of the case at every power-up
  task use_fixed_readout(int unsigned index);
    env.puf.load_fixed($sformatf("readout%0d.hex", index));
  endtask

  // Decode checks of every reconstruct

  int unsigned mark_beats = 0;
  int unsigned mark_gmd_dones = 0;
  int unsigned mark_level_dones = 0;
  int unsigned mark_starts = 0;
  int unsigned windows_checked = 0;
  int unsigned decodes_checked = 0;
  int unsigned fetches_checked = 0;
  int unsigned decodes_skipped = 0;

  // Note where a command starts, before its push
  function void decode_mark();
    mark_beats = env.nvm.log.size();
    mark_gmd_dones = fault.gmd_dones;
    mark_level_dones = fault.level_dones;
    mark_starts = fault.gmd_starts;
  endfunction

  // A reconstruct whose window ran: its length, the record as the fetch stored it,
  // and the trial pass flags of both levels against the model
  task automatic check_decode(string name);
    logic [7:0] status = exp.get({name, ".status"});
    logic [31:0] passed;
    int unsigned length;
    if (status != ST_OK && status != ST_ERR_TAG && status != ST_ERR_DECODE) return;
    length = window_length(name, mark_beats);
    igp_check::equal({name, ": window cycles"}, length, igp_spec::window_cycles);
    windows_checked++;
    if (!fault.decode_peeks) begin
      decodes_skipped++;
      return;
    end
    check_fetch(name);
    if (!exp.has({name, ".passed"})) return;
    passed = exp.get({name, ".passed"});
    igp_check::equal({name, ": level-1 dones"}, fault.level_dones - mark_level_dones, 1);
    igp_check::equal({name, ": GMD dones"}, fault.gmd_dones - mark_gmd_dones, 1);
    igp_check::equal({name, ": level-1 pass flags at the level-1 done"},
                     fault.level1_pass[SPEC_TRIALS-1:0], passed[SPEC_TRIALS-1:0]);
    igp_check::equal({name, ": pass flags of both levels at the GMD done"},
                     fault.trial_pass[SPEC_LEVELS*SPEC_TRIALS-1:0],
                     passed[SPEC_LEVELS*SPEC_TRIALS-1:0]);
    igp_check::equal({name, ": GMD failure"}, fault.gmd_fail, status == ST_ERR_DECODE);
    decodes_checked++;
  endtask

  // At the GMD start the record rows hold the record in NVM, and no row above the
  // share rows has been written
  task automatic check_fetch(string name);
    int unsigned wrong = 0;
    int unsigned above = 0;
    igp_check::equal({name, ": GMD starts"}, fault.gmd_starts - mark_starts, 1);
    for (int unsigned row = 0; row < SPEC_RECORD_ROWS; row++) begin
      logic [63:0] expected = {env.nvm.read_word(env.nvm_base + 8 * row + 4),
                               env.nvm.read_word(env.nvm_base + 8 * row)};
      if (fault.rows_at_start[row] !== expected) begin
        if (wrong < 4)
          $display("%s: work RAM row %0d holds %016h, record row %016h", name, row,
                   fault.rows_at_start[row], expected);
        wrong++;
      end
    end
    for (int unsigned row = SPEC_SHARE_ROWS_END; row < SPEC_WRAM_ROWS; row++)
      if (fault.rows_at_start[row] !== '0) above++;
    igp_check::equal({name, ": record rows differing from NVM at the GMD start"}, wrong, 0);
    igp_check::equal({name, ": rows above the share rows written"}, above, 0);
    fetches_checked++;
  endtask

  // Every NVM write of an enroll lies inside its record, and one that passes writes
  // every word. A burst restarted after an ERROR writes its first beats again.
  function automatic void check_record_extent(string name, int unsigned first, bit passed);
    int unsigned outside = 0;
    bit written[logic [31:0]];
    for (int unsigned i = first; i < env.nvm.log.size(); i++) begin
      if (!env.nvm.log[i].write || env.nvm.log[i].error) continue;
      written[env.nvm.log[i].addr] = 1'b1;
      if (env.nvm.log[i].addr < env.nvm_base ||
          env.nvm.log[i].addr >= env.nvm_base + 4 * SPEC_RECORD_WORDS) begin
        if (outside == 0)
          $display("%s: NVM write at %08h outside the record", name, env.nvm.log[i].addr);
        outside++;
      end
    end
    igp_check::equal({name, ": NVM writes outside the record"}, outside, 0);
    if (passed) igp_check::equal({name, ": NVM words written"}, written.num(), SPEC_RECORD_WORDS);
  endfunction

  // Check a recoverable alert, its interrupt and that ALERT_CLEAR clears it
  task check_alert_irq(string what, int unsigned cause);
    apb.write(REG_INTR_ENABLE, 32'h1 << INTR_ALERT);
    env.cycles(2);
    igp_check::equal({what, ": o_irq from the alert"}, ctl.irq, 1'b1);
    env.check_alert(what, cause);
    env.cycles(2);
    igp_check::equal({what, ": o_irq after clear"}, ctl.irq, 1'b0);
    apb.write(REG_INTR_ENABLE, 32'h1 << INTR_RESULT);
  endtask

  // Wait until the NVM model has seen a number of new beats
  task wait_beats(int unsigned first, int unsigned count);
    int unsigned start = ctl.cycle;
    while (env.nvm.log.size() < first + count) begin
      @(posedge ctl.clk);
      if (ctl.cycle - start > 400000) $fatal(1, "NVM beats never arrived");
    end
  endtask

  // Start a zeroize, returning the cycle of its register write
  task automatic zeroize(output int unsigned write_cycle);
    ctl.zeroize_window <= 1'b1;
    env.puf.note_abort();
    apb.write(REG_ZEROIZE, 32'h1);
    write_cycle = ctl.cycle;
  endtask

  // Wait for zeroize_done, then clear it
  task automatic wait_zeroize(string what);
    logic [31:0] data;
    int unsigned start = ctl.cycle;
    do begin
      apb.read(REG_INTR_STATE, data);
      if (ctl.cycle - start > 10000) $fatal(1, "%s: zeroize never completed", what);
    end while (!data[INTR_ZEROIZE_DONE]);
    apb.write(REG_INTR_STATE, 32'h1 << INTR_ZEROIZE_DONE);
    apb.read(REG_STATUS, data);
    igp_check::equal({what, ": zeroize_busy after done"}, igp_regs::zeroize_busy(data), 1'b0);
    ctl.zeroize_window <= 1'b0;
    $display("[%0d] %s: zeroize done after %0d cycles", ctl.cycle, what, ctl.cycle - start);
  endtask

  task automatic wait_results(int unsigned count);
    logic [31:0] status;
    int unsigned start = ctl.cycle;
    do begin
      apb.read(REG_STATUS, status);
      if (ctl.cycle - start > 200000) $fatal(1, "result queue never reached %0d", count);
    end while (igp_regs::res_count(status) < count);
  endtask

  task automatic pop_check(string what, logic [3:0] opcode, logic [7:0] status);
    logic [31:0] result;
    apb.read(REG_RESULT, result);
    igp_check::equal({what, ": result valid"}, result[31], 1'b1);
    igp_check::equal({what, ": result opcode"}, result[11:8], opcode);
    igp_check::equal({what, ": result status"}, result[7:0], status);
  endtask

  task automatic push_check(string what, logic [3:0] opcode, logic [2:0] slot, logic [3:0] parent,
                            logic [3:0] policy, logic expected_err);
    logic slverr;
    env.push(opcode, slot, parent, policy, slverr);
    igp_check::equal({what, ": PSLVERR of the push"}, slverr, expected_err);
  endtask

  // 1. Enroll through the ports, record equal to the model's

  task test_enroll();
    env.wait_wipe();
    for (int unsigned device = 0; device < 2; device++) begin
      string name = $sformatf("enroll%0d", device);
      int unsigned first;
      logic [31:0] status;
      if (device == 0) begin
        env.nvm_base = 32'h0010_0000;
        env.nvm.wait_fixed = 2;
        env.nvm.wait_random = 0;
        env.configure(PWR_SETTLE_RESET, PWR_OFF_RESET);
      end else begin
        env.nvm_base = 32'h0123_4540;
        env.nvm.wait_fixed = 0;
        env.nvm.wait_random = 3;
        env.puf.on_delay = 97.1;
        env.puf.off_delay = 3.3;

        // Model a macro that loses written data within 20 cycles, so that software
        // may program a short off-time
        env.puf.retention_cycles = 20;
        env.configure(16, 24);
      end
      use_device(device);
      first = env.nvm.log.size();
      do_enroll(name);
      env.nvm.check_record_bursts(name, env.nvm_base, 1'b1, first, 0);
      env.check_vault(name, 32'h0);
      apb.read(REG_STATUS, status);
      igp_check::equal({name, ": STATUS.root_valid"}, igp_regs::root_valid(status), 1'b0);
    end
  endtask

  // 2. Enroll, reconstruct, derive and sideload

  task test_reconstruct();
    start_device(0);
    env.nvm.wait_fixed = 1;
    do_enroll("enroll");
    env.nvm.wait_fixed = 0;
    env.nvm.wait_random = 2;
    run_steps("main");
  endtask

  // 3. One flipped record bit fails the tag or the header

  task test_flip();
    start_device(0);
    load_record("nvm");
    do_reconstruct("clean");
    for (int unsigned i = 0; i < exp.get_int("flips"); i++) begin
      string name = $sformatf("flip%0d", i);
      run_step_flip(name);
      do_reconstruct(name);
      do_derive({name, ".derive"});
      env.check_no_keys(name);
      apb.write(REG_ALERT_CLEAR, 32'hf);
      apb.write(REG_INTR_STATE, 32'h1 << INTR_ALERT);
      run_step_flip({name, ".restore"});
    end

    // A record of release 1.x fails its header before the window would close
    load_record("old");
    do_reconstruct("old.run");
    igp_check::require($sformatf("old.run: result %0d cycles after the last record beat",
                                 env.irq_rise_cycle - env.nvm.last_read_cycle),
                       env.irq_rise_cycle - env.nvm.last_read_cycle < igp_spec::window_cycles);
    env.check_no_keys("old.run");
    load_record("nvm");
    do_reconstruct("old.after");
  endtask

  task run_step_flip(string name);
    env.nvm.flip_bit(env.nvm_base, exp.get_int({name, ".word"}), exp.get_int({name, ".bit"}));
  endtask

  // 4. All-zero and stuck SRAM fail the health tests

  task test_health();
    start_device(0);
    load_record("nvm");
    env.puf.mode = igp_puf_model::PUF_ZERO;
    do_reconstruct("zero");
    check_alert_irq("zero", RECOV_HEALTH);
    env.puf.mode = igp_puf_model::PUF_STUCK;
    env.puf.stuck_word = exp.get("stuck.word");
    do_reconstruct("stuck");
    check_alert_irq("stuck", RECOV_HEALTH);
    do_enroll("stuck_enroll");
    check_alert_irq("stuck_enroll", RECOV_HEALTH);
    env.puf.mode = igp_puf_model::PUF_CELLS;
    do_reconstruct("after");
    apb.read_check("after: ALERT_CAUSE", REG_ALERT_CAUSE, 32'h0);

    // Too few and too many ones, with no stuck word
    use_device(2);
    do_reconstruct("bias_low");
    check_alert_irq("bias_low", RECOV_HEALTH);
    use_device(3);
    do_enroll("bias_high");
    check_alert_irq("bias_high", RECOV_HEALTH);
    use_device(0);
    do_reconstruct("after_bias");
    apb.read_check("after_bias: ALERT_CAUSE", REG_ALERT_CAUSE, 32'h0);
  endtask

  // 5. A power acknowledge that never comes or never falls

  task test_power();
    int unsigned timeout = exp.get_int("timeout");
    int unsigned waited;
    start_device(0);
    apb.write(REG_PWR_TIMEOUT, timeout);
    load_record("nvm");

    env.puf.ack_never = 1'b1;
    do_reconstruct("never");
    waited = env.puf.req_fall_cycle - env.puf.req_rise_cycle;
    $display("[%0d] never: request dropped after %0d cycles, timeout %0d", ctl.cycle, waited,
             timeout);
    igp_check::require($sformatf("never: request dropped after %0d cycles", waited),
                       waited >= timeout && waited <= timeout + 8);
    igp_check::equal("never: request low", env.puf.vif.pwr_req, 1'b0);
    check_alert_irq("never", RECOV_POWER);
    env.puf.ack_never = 1'b0;

    env.puf.ack_hold = 1'b1;
    do_reconstruct("hold");
    waited = env.result_cycle - env.puf.req_fall_cycle;
    igp_check::require($sformatf("hold: failed %0d cycles after the request fell", waited),
                       waited >= timeout && waited <= timeout + 64);
    check_alert_irq("hold", RECOV_POWER);
    env.puf.ack_hold = 1'b0;
    env.cycles(20);

    do_reconstruct("after");
    apb.read_check("after: ALERT_CAUSE", REG_ALERT_CAUSE, 32'h0);
  endtask

  // 6. AHB ERROR responses: one restart succeeds, too many fail

  task test_bus();
    int unsigned limit = exp.get_int("retry_limit");
    int unsigned first;
    int unsigned errors;
    start_device(0);
    load_record("nvm");
    apb.write(REG_BUS_RETRY, limit);
    env.nvm.wait_random = 2;

    env.nvm.err_addr_on = 1'b1;
    env.nvm.err_addr = env.nvm_base + 4 * exp.get_int("error_word");
    env.nvm.err_addr_left = 1;
    first = env.nvm.log.size();
    do_reconstruct("retry");
    env.nvm.check_record_bursts("retry", env.nvm_base, 1'b0, first, 1);
    apb.read_check("retry: ALERT_CAUSE", REG_ALERT_CAUSE, 32'h0);
    do_derive("retry.derive");
    do_sideload("retry.sideload");

    env.nvm.err_addr = env.nvm_base + 4 * exp.get_int("fail_word");
    env.nvm.err_addr_left = -1;
    errors = env.nvm.errors;
    do_reconstruct("fail");
    igp_check::equal("fail: ERROR responses", env.nvm.errors - errors, limit + 1);
    check_alert_irq("fail", RECOV_BUS);

    // One ERROR in a write burst, then too many
    env.nvm.err_addr = env.nvm_base + 4 * exp.get_int("wretry.error_word");
    env.nvm.err_addr_left = 1;
    first = env.nvm.log.size();
    do_enroll("wretry");
    env.nvm.check_record_bursts("wretry", env.nvm_base, 1'b1, first, 1);
    apb.read_check("wretry: ALERT_CAUSE", REG_ALERT_CAUSE, 32'h0);
    env.nvm.err_addr = env.nvm_base + 4 * exp.get_int("wfail.error_word");
    env.nvm.err_addr_left = -1;
    errors = env.nvm.errors;
    do_enroll("wfail");
    igp_check::equal("wfail: ERROR responses", env.nvm.errors - errors, limit + 1);
    check_alert_irq("wfail", RECOV_BUS);
    env.nvm.err_addr_on = 1'b0;
    load_record("wretry");
    do_reconstruct("wafter");
  endtask

  // 7. The reconstruct window has one length whatever the outcome

  task test_window();
    int unsigned runs = exp.get_int("runs");
    int unsigned lengths[$];
    int unsigned device = 0;
    start_device(0);
    load_record("nvm");
    env.nvm.wait_random = 1;
    for (int unsigned i = 0; i < runs; i++) begin
      string name = $sformatf("win%0d", i);
      int unsigned first = env.nvm.log.size();
      int unsigned length;
      logic [31:0] result;
      if (exp.get_int({name, ".device"}) != device) begin
        device = exp.get_int({name, ".device"});
        use_device(device);
      end
      if (exp.has({name, ".flip.word"})) run_step_flip({name, ".flip"});
      env.use_readout(name);
      push_check(name, OP_RECONSTRUCT, 3'd0, 4'd0, 4'd0, 1'b0);

      // Keep the engines and the register port busy inside one window
      if (i == 1) begin
        wait_beats(first, SPEC_RECORD_WORDS);
        fork
          env.engine[0].fetch_loop(3'd0);
          env.engine[2].fetch_loop(3'd5);
          begin
            logic [31:0] data;
            repeat (200) apb.read(REG_STATUS, data);
            env.engine[0].loop_stop = 1'b1;
            env.engine[2].loop_stop = 1'b1;
          end
        join
      end

      // Read STATUS or INTR_STATE as they are in the last cycle before the window
      // end that the first run measured, or in the cycle of the window end
      if (i >= 2 && lengths.size() > 0) begin
        int offset = (i == 3) ? 0 : -1;
        logic [11:0] addr = (i == 4) ? REG_INTR_STATE : REG_STATUS;
        logic [31:0] data;
        logic seen;
        wait_beats(first, SPEC_RECORD_WORDS);
        wait_cycle(env.nvm.last_read_cycle + lengths[0] + offset - APB_SAMPLE_DELAY);
        apb.read(addr, data);
        seen = (i == 4) ? data[INTR_RESULT] : igp_regs::res_count(data) != 0;
        igp_check::equal($sformatf("%s: %s read %0d cycles from the window end", name,
                                   i == 4 ? "INTR_STATE.result" : "STATUS.res_count", offset),
                         seen, offset >= 0);
      end
      env.wait_result(result);
      igp_check::equal({name, ": status"}, result[7:0], exp.get({name, ".status"}));
      length = window_length(name, first);
      env.nvm.check_record_bursts(name, env.nvm_base, 1'b0, first, 0);
      igp_check::require({name, ": no entropy word inside the window"},
                         env.ent.last_cycle < env.nvm.last_read_cycle);
      $display("[%0d] %s: status %02h, window %0d cycles", ctl.cycle, name, result[7:0], length);
      lengths.push_back(length);
      if (exp.has({name, ".flip.word"})) run_step_flip({name, ".flip"});
    end
    window_ro_runs(lengths);
    apb.write(REG_ALERT_CLEAR, 32'hf);
    check_windows("window", lengths);
  endtask

  // RO reconstructs against an RO record have the window of the SRAM ones: two
  // that pass, one with a flipped offset bit and one of another device
  task automatic window_ro_runs(ref int unsigned lengths[$]);
    int unsigned runs = exp.get_int("ro_runs");
    int unsigned device = 0;
    env.command_limit = RO_COMMAND_LIMIT;
    fork
      watch_ro();
    join_none
    use_ro_device(device);
    load_record("ronvm");
    env.select_source(1'b1, exp.get_int("rwin0.gate"));
    for (int unsigned i = 0; i < runs; i++) begin
      string name = $sformatf("rwin%0d", i);
      int unsigned first = env.nvm.log.size();
      int unsigned length;
      if (exp.get_int({name, ".device"}) != device) begin
        device = exp.get_int({name, ".device"});
        use_ro_device(device);
      end
      if (exp.has({name, ".flip.word"})) run_step_flip({name, ".flip"});
      ro_command(name, OP_RECONSTRUCT);
      length = window_length(name, first);
      env.nvm.check_record_bursts(name, env.nvm_base, 1'b0, first, 0);
      igp_check::require({name, ": no entropy word inside the window"},
                         env.ent.last_cycle < env.nvm.last_read_cycle);
      $display("[%0d] %s: RO device %0d, status %02h, window %0d cycles", ctl.cycle, name, device,
               exp.get({name, ".status"}), length);
      lengths.push_back(length);
      if (exp.has({name, ".flip.word"})) run_step_flip({name, ".flip"});
    end
  endtask

  // Cycles from the edge at which an APB read starts to the cycle whose register
  // values it returns, the first cycle of its access phase
  localparam int unsigned APB_SAMPLE_DELAY = 2;

  task automatic wait_cycle(int unsigned target);
    while (ctl.cycle < target) @(posedge ctl.clk);
  endtask

  // 8. Zeroize in mid-decode, during NVM bursts and before a slot write

  task test_zeroize();
    start_device(0);
    load_record("nvm");
    zeroize_idle();
    zeroize_decode();
    zeroize_write_burst();
    zeroize_read_burst();
    zeroize_derive();
  endtask

  // Zeroize in every step of an enroll and of a reconstruct
  task test_zeroize_steps();
    start_device(0);
    load_record("nvm");
    zeroize_enroll_steps();
    zeroize_sweep("zr", OP_RECONSTRUCT);
    do_reconstruct("zr.after");
    zeroize_derive_start();
  endtask

  // Queue a derive behind another and zeroize from two cycles before the first
  // result to six after it, so that some land in the second derive's checks
  task zeroize_derive_start();
    localparam int FIRST_OFFSET = -2;
    int unsigned points = exp.get_int("zd.points");
    int unsigned first_length = 0;
    for (int unsigned i = 0; i < points; i++) begin
      string name = $sformatf("zd%0d", i);
      string first = {name, ".first"};
      string second = {name, ".second"};
      int unsigned push_cycle;
      int unsigned write_cycle;
      logic [31:0] data;
      logic [31:0] result;
      bit posted;
      do_reconstruct({name, ".recon"});
      env.write_label(exp.get({first, ".label"}));
      push_check(first, OP_DERIVE, 3'(exp.get_int({first, ".slot"})), PARENT_ROOT,
                 4'(exp.get_int({first, ".policy"})), 1'b0);
      push_cycle = ctl.cycle;
      env.write_label(exp.get({second, ".label"}));
      push_check(second, OP_DERIVE, 3'(exp.get_int({second, ".slot"})), PARENT_ROOT,
                 4'(exp.get_int({second, ".policy"})), 1'b0);

      // The first point measures the first derive and lets both finish
      if (i == 0) begin
        wait_results(1);
        first_length = env.irq_rise_cycle - push_cycle;
        pop_check(first, OP_DERIVE, exp.get({first, ".status"}));
        apb.write(REG_INTR_STATE, 32'h1 << INTR_RESULT);
        wait_results(1);
        pop_check(second, OP_DERIVE, exp.get({second, ".status"}));
        apb.write(REG_INTR_STATE, 32'h1 << INTR_RESULT);
        env.check_vault(second, exp.get({second, ".vault"}));
        $display("[%0d] %s: first derive posted %0d cycles after its push", ctl.cycle, name,
                 first_length);
        zeroize(write_cycle);
        zeroize_outcome(name, 0);
        continue;
      end

      // Complete the ZEROIZE write around the cycle of the first derive's result
      wait_cycle(push_cycle + first_length + FIRST_OFFSET + i - 1 - APB_WRITE_CYCLES);
      zeroize(write_cycle);
      wait_zeroize(name);
      posted = env.irq_rise_cycle > push_cycle;
      $display("[%0d] %s: zeroize written %0d cycles after the first derive's push, %s",
               ctl.cycle, name, write_cycle - push_cycle,
               posted ? "after its result" : "before its result");
      if (posted)
        igp_check::require($sformatf("%s: result posted %0d cycles after the zeroize write", name,
                                     env.irq_rise_cycle - write_cycle),
                           env.irq_rise_cycle <= write_cycle + 1);
      apb.read_check({name, ": DISCARDED"}, REG_DISCARDED, posted ? 1 : 2);
      env.check_vault(name, 32'h0);
      if (posted) begin
        pop_check(first, OP_DERIVE, exp.get({first, ".status"}));
        apb.write(REG_INTR_STATE, 32'h1 << INTR_RESULT);
      end
      env.cycles(50);
      apb.read(REG_STATUS, data);
      igp_check::equal({name, ": results after the zeroize"}, igp_regs::res_count(data), 0);
      apb.read(REG_RESULT, result);
      igp_check::equal({name, ": RESULT after the zeroize"}, result[31], 1'b0);
    end
  endtask

  // Check the end of a zeroize: done raised, the vault empty, no result posted
  task automatic zeroize_outcome(string name, int unsigned discarded);
    logic [31:0] data;
    wait_zeroize(name);
    apb.read_check({name, ": DISCARDED"}, REG_DISCARDED, discarded);
    env.check_vault(name, 32'h0);
    apb.read_check({name, ": SLOT_POLICY"}, REG_SLOT_POLICY, 32'h0);
    igp_check::equal({name, ": PUF power request"}, env.puf.vif.pwr_req, 1'b0);
    igp_check::equal({name, ": entropy request"}, env.ent.vif.req, 1'b0);
    env.cycles(50);
    apb.read(REG_STATUS, data);
    igp_check::equal({name, ": results after the zeroize"}, igp_regs::res_count(data), 0);
    apb.read(REG_INTR_STATE, data);
    igp_check::equal({name, ": INTR_STATE.result"}, data[INTR_RESULT], 1'b0);
  endtask

  // Zeroize an idle block with four slots while every engine asks for its slot
  task zeroize_idle();
    int unsigned write_cycle;
    logic err[NUM_PORTS];
    logic [255:0] key[NUM_PORTS];
    int unsigned latency[NUM_PORTS];
    logic [31:0] data;
    do_reconstruct("zi.recon");
    for (int unsigned p = 0; p < NUM_PORTS; p++) do_derive($sformatf("zi.slot%0d", p));
    env.check_vault("zi.full", exp.get("zi.full.vault"));
    zeroize(write_cycle);
    fork
      env.engine[0].fetch(3'd0, err[0], key[0], latency[0]);
      env.engine[1].fetch(3'd1, err[1], key[1], latency[1]);
      env.engine[2].fetch(3'd2, err[2], key[2], latency[2]);
      env.engine[3].fetch(3'd3, err[3], key[3], latency[3]);
    join
    apb.read(REG_STATUS, data);
    igp_check::equal("zi: zeroize_busy after the acknowledges", igp_regs::zeroize_busy(data),
                     1'b1);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      string name = $sformatf("zi.during%0d", p);
      igp_check::equal({name, ": error"}, err[p], exp.get({name, ".err"}));
      igp_check::equal({name, ": key"}, key[p], 256'h0);
    end
    zeroize_outcome("zi", 0);
    env.check_alert("zi", RECOV_SIDELOAD);
    do_derive("zi.after");
  endtask

  task zeroize_decode();
    int unsigned first;
    int unsigned write_cycle;
    logic [31:0] data;
    logic [31:0] result;
    do_reconstruct("z.recon");
    do_derive("z.slot0");

    // Three results wait in the queue, one reconstruct runs, four commands queue
    for (int unsigned i = 0; i < 3; i++) begin
      string name = $sformatf("z.fill%0d", i);
      env.write_label(exp.get({name, ".label"}));
      push_check(name, OP_DERIVE, 3'(exp.get_int({name, ".slot"})),
                 4'(exp.get_int({name, ".parent"})), 4'(exp.get_int({name, ".policy"})), 1'b0);
    end
    wait_results(3);
    env.use_readout("z.running");
    first = env.nvm.log.size();
    push_check("z.running", OP_RECONSTRUCT, 3'd0, 4'd0, 4'd0, 1'b0);
    for (int unsigned i = 0; i < 4; i++)
      push_check($sformatf("z.queued%0d", i), OP_DERIVE, 3'd7, PARENT_ROOT, 4'b0100, 1'b0);
    apb.read(REG_STATUS, data);
    igp_check::equal("z.running: STATUS.cmd_count", igp_regs::cmd_count(data), 4);
    igp_check::equal("z.running: STATUS.res_count", igp_regs::res_count(data), 3);
    wait_beats(first, SPEC_RECORD_WORDS);
    env.cycles(600);

    // Keys are gone within 64 cycles of the write
    zeroize(write_cycle);
    env.check_vault("z.running", 32'h0);
    env.engine[0].fetch_check("z.running after zeroize", 3'd0, 1'b1, 256'h0);
    igp_check::require($sformatf("z.running: vault checked %0d cycles after the zeroize",
                                 ctl.cycle - write_cycle),
                       ctl.cycle - write_cycle <= ZEROIZE_CLEAR_LIMIT);
    wait_zeroize("z.running");
    apb.read_check("z.running: DISCARDED", REG_DISCARDED, 32'd5);
    apb.read(REG_STATUS, data);
    igp_check::equal("z.running: res_count after zeroize", igp_regs::res_count(data), 3);
    igp_check::equal("z.running: cmd_count after zeroize", igp_regs::cmd_count(data), 0);
    igp_check::equal("z.running: power request", env.puf.vif.pwr_req, 1'b0);
    for (int unsigned i = 0; i < 3; i++) begin
      string name = $sformatf("z.fill%0d", i);
      pop_check(name, OP_DERIVE, exp.get({name, ".status"}));
    end
    apb.read(REG_RESULT, result);
    igp_check::equal("z.running: no result added", result[31], 1'b0);
    apb.write(REG_INTR_STATE, 32'h7);
    apb.write(REG_ALERT_CLEAR, 32'hf);
    env.check_vault("z.running: after", 32'h0);
  endtask

  // Zeroize in the second write burst of an enroll
  task zeroize_write_burst();
    int unsigned first;
    int unsigned write_cycle;
    int unsigned burst_first = 0;
    int unsigned zero_beats = 0;
    int unsigned burst_beats = 0;
    logic [31:0] data;
    env.nvm.wait_fixed = 2;
    env.use_readout("z.enroll");
    first = env.nvm.log.size();
    push_check("z.enroll", OP_ENROLL, 3'd0, 4'd0, 4'd0, 1'b0);
    wait_beats(first, 20);
    zeroize(write_cycle);
    wait_zeroize("z.enroll");
    env.cycles(50);

    // The burst in flight ends with its own beats, zero data after the zeroize
    for (int unsigned i = first; i < env.nvm.log.size(); i++)
      if (env.nvm.log[i].trans == HTRANS_NONSEQ && env.nvm.log[i].accept_cycle <= write_cycle)
        burst_first = i;
    for (int unsigned i = burst_first; i < env.nvm.log.size(); i++) begin
      igp_check::equal($sformatf("z.enroll: beat %0d after the zeroize is a write", i - first),
                       env.nvm.log[i].write, 1'b1);
      if (i > burst_first)
        igp_check::equal($sformatf("z.enroll: beat %0d continues the burst", i - first),
                         env.nvm.log[i].trans, HTRANS_SEQ);
      if (env.nvm.log[i].accept_cycle > write_cycle + 1) begin
        igp_check::equal($sformatf("z.enroll: write data of beat %0d", i - first),
                         env.nvm.log[i].data, 32'h0);
        zero_beats++;
      end
      burst_beats++;
    end
    igp_check::equal("z.enroll: beats of the last burst", burst_beats, 16);
    $display("[%0d] z.enroll: burst finished with %0d zero beats", ctl.cycle, zero_beats);
    apb.read_check("z.enroll: DISCARDED", REG_DISCARDED, 32'd1);
    apb.read(REG_STATUS, data);
    igp_check::equal("z.enroll: no result", igp_regs::res_count(data), 0);
    env.nvm.wait_fixed = 0;
    load_record("nvm");
  endtask

  // Zeroize in a fetch read burst
  task zeroize_read_burst();
    int unsigned first;
    int unsigned write_cycle;
    int unsigned burst_first = 0;
    int unsigned burst_beats = 0;
    logic [31:0] data;
    env.nvm.wait_fixed = 1;
    env.use_readout("z.fetch");
    first = env.nvm.log.size();
    push_check("z.fetch", OP_RECONSTRUCT, 3'd0, 4'd0, 4'd0, 1'b0);
    wait_beats(first, 100);
    zeroize(write_cycle);
    wait_zeroize("z.fetch");
    env.cycles(50);
    for (int unsigned i = first; i < env.nvm.log.size(); i++)
      if (env.nvm.log[i].trans == HTRANS_NONSEQ && env.nvm.log[i].accept_cycle <= write_cycle)
        burst_first = i;
    burst_beats = env.nvm.log.size() - burst_first;
    igp_check::equal("z.fetch: beats of the last burst", burst_beats, 16);
    apb.read_check("z.fetch: DISCARDED", REG_DISCARDED, 32'd1);
    apb.read(REG_STATUS, data);
    igp_check::equal("z.fetch: no result", igp_regs::res_count(data), 0);
    env.check_vault("z.fetch", 32'h0);
    env.nvm.wait_fixed = 0;
  endtask

  // Zeroize a few cycles before a derive writes its slot
  task zeroize_derive();
    int unsigned runs = exp.get_int("z.sweep");
    int unsigned write_offset = 0;
    for (int unsigned i = 0; i < runs; i++) begin
      string name = $sformatf("z.sweep%0d", i);
      int unsigned push_cycle;
      int unsigned write_cycle;
      logic [31:0] result;
      logic [31:0] data;
      do_reconstruct(name);
      env.write_label(exp.get({name, ".derive.label"}));
      push_check(name, OP_DERIVE, 3'd2, PARENT_ROOT, 4'(exp.get_int({name, ".derive.policy"})),
                 1'b0);
      push_cycle = ctl.cycle;
      if (i == 0) begin
        // Find the cycle the slot is written through its engine
        fork
          env.engine[2].fetch_loop(3'd2);
          begin
            env.wait_result(result);
            env.cycles(8);
            env.engine[2].loop_stop = 1'b1;
          end
        join
        igp_check::equal({name, ": derive status"}, result[7:0], exp.get({name, ".derive.status"}));
        foreach (env.engine[2].history[k]) begin
          if (!env.engine[2].history[k].err) begin
            write_offset = env.engine[2].history[k].cycle - push_cycle;
            break;
          end
        end
        igp_check::require({name, ": derived key seen on its port"}, write_offset != 0);
        $display("[%0d] %s: slot served %0d cycles after the push", ctl.cycle, name,
                 write_offset);
        zeroize(write_cycle);
      end else begin
        // Let the zeroize write land i + 1 cycles before the slot is first served
        int unsigned target = push_cycle + write_offset - (i + 1);
        while (ctl.cycle + 3 < target) @(posedge ctl.clk);
        zeroize(write_cycle);
        $display("[%0d] %s: zeroize %0d cycles after the push", ctl.cycle, name,
                 write_cycle - push_cycle);
      end
      wait_zeroize(name);
      env.check_vault({name, ": after zeroize"}, 32'h0);
      env.engine[2].fetch_check({name, ": after zeroize"}, 3'd2, 1'b1, 256'h0);
      env.cycles(100);
      env.check_vault({name, ": later"}, 32'h0);

      // Empty the result queue
      apb.read(REG_STATUS, data);
      repeat (igp_regs::res_count(data)) apb.read(REG_RESULT, result);
      apb.write(REG_INTR_STATE, 32'h7);
      apb.write(REG_ALERT_CLEAR, 32'hf);
    end
  endtask

  // Zeroize points of the step sweeps, as the case generator names them
  localparam int unsigned AT_READOUT = 1;
  localparam int unsigned AT_TIE_WORD = 2;
  localparam int unsigned AT_AFTER_TIE = 3;
  localparam int unsigned AT_GAP_SIXTEENTH = 4;
  localparam int unsigned AT_BEFORE_WRITE = 5;
  localparam int unsigned AT_WINDOW_SIXTEENTH = 6;
  localparam int unsigned AT_BEFORE_RESULT = 7;
  localparam int unsigned AT_ENTROPY_WORD = 8;
  localparam int unsigned APB_WRITE_CYCLES = 3;

  // Gap from the last tie word to the first NVM write, and the window, both measured
  int unsigned sweep_gap = 0;
  int unsigned sweep_window = 0;

  // A full enroll gives the gap that the enroll points are spread across
  task zeroize_enroll_steps();
    int unsigned first = env.nvm.log.size();
    do_enroll("ze.ref");
    sweep_gap = env.nvm.log[first].accept_cycle - env.ent.last_cycle;
    $display("[%0d] ze.ref: first NVM write %0d cycles after the last tie word", ctl.cycle,
             sweep_gap);
    zeroize_sweep("ze", OP_ENROLL);
  endtask

  task automatic wait_entropy(int unsigned count);
    int unsigned start = ctl.cycle;
    while (env.ent.delivered < count) begin
      @(posedge ctl.clk);
      if (ctl.cycle - start > 100000) $fatal(1, "entropy word %0d never drawn", count);
    end
  endtask

  // Refill a slot, start a command and zeroize it at each point of the list
  task automatic zeroize_sweep(string prefix, logic [3:0] opcode);
    int unsigned points = exp.get_int({prefix, ".points"});
    int unsigned lengths[$];
    for (int unsigned i = 0; i < points; i++) begin
      string name = $sformatf("%s%0d", prefix, i);
      string run = {name, ".run"};
      int unsigned where = exp.get_int({name, ".where"});
      int unsigned at = exp.get_int({name, ".at"});
      int unsigned first = env.nvm.log.size();
      int unsigned powerups;
      int unsigned delivered;
      int unsigned write_cycle;
      int unsigned tie_cycle;
      int unsigned last_beat;
      string place;

      // A root and one slot before the command
      do_reconstruct({name, ".recon"});
      if (exp.get({name, ".recon.status"}) == ST_OK) lengths.push_back(window_length(name, first));
      if (lengths.size() > 0) sweep_window = lengths[0];
      do_derive({name, ".slot"});

      env.use_readout(run);
      first = env.nvm.log.size();
      powerups = env.puf.powerups;
      delivered = env.ent.delivered;
      push_check(run, opcode, 3'd0, 4'd0, 4'd0, 1'b0);
      case (where)
        AT_READOUT: begin
          while (env.puf.powerups < powerups + at) @(posedge ctl.clk);
          env.cycles(30);
          place = $sformatf("in readout %0d", at);
        end
        AT_ENTROPY_WORD: begin
          wait_entropy(delivered + at);
          place = $sformatf("after entropy word %0d", at);
        end
        AT_TIE_WORD: begin
          wait_entropy(delivered + DRAW_WORDS + at);
          place = $sformatf("after tie word %0d", at);
        end
        AT_AFTER_TIE, AT_GAP_SIXTEENTH, AT_BEFORE_WRITE: begin
          wait_entropy(delivered + ENROLL_WORDS);
          tie_cycle = env.ent.last_cycle;
          case (where)
            AT_AFTER_TIE: wait_cycle(tie_cycle + at);
            AT_GAP_SIXTEENTH: wait_cycle(tie_cycle + sweep_gap * at / 16);
            default: wait_cycle(tie_cycle + sweep_gap - at - APB_WRITE_CYCLES);
          endcase
          place = $sformatf("%0d cycles after the last tie word of %0d", ctl.cycle - tie_cycle,
                            sweep_gap);
        end
        AT_WINDOW_SIXTEENTH, AT_BEFORE_RESULT: begin
          wait_beats(first, SPEC_RECORD_WORDS);
          last_beat = env.nvm.last_read_cycle;
          if (where == AT_WINDOW_SIXTEENTH) wait_cycle(last_beat + sweep_window * at / 16);
          else wait_cycle(last_beat + sweep_window - at - APB_WRITE_CYCLES);
          place = $sformatf("%0d cycles into the window of %0d", ctl.cycle - last_beat,
                            sweep_window);
        end
        default: $fatal(1, "%s: unknown zeroize point %0d", name, where);
      endcase
      zeroize(write_cycle);
      if (opcode == OP_ENROLL && env.nvm.log.size() > first) place = {place, ", in the store"};
      $display("[%0d] %s: zeroize %s", ctl.cycle, run, place);
      zeroize_outcome(run, 1);
      if (opcode == OP_ENROLL) load_record("ze.ref");
    end
    if (lengths.size() > 0) check_windows(prefix, lengths);
  endtask

  // Response wipe bounds of the interface specification, in cycles after the one in
  // which the Keccak unit takes the last response lane
  localparam int unsigned WIPE_REGS_RECONSTRUCT = 3;
  localparam int unsigned WIPE_ROWS_RECONSTRUCT = 97;
  localparam int unsigned WIPE_RDATA_RECONSTRUCT = 98;
  localparam int unsigned WIPE_REGS_ENROLL = 6;
  localparam int unsigned WIPE_ROWS_ENROLL = 114;
  localparam int unsigned WIPE_RDATA_ENROLL = 115;

  // Bit of the work RAM read data register in fault.secret_set
  localparam int unsigned SECRET_RDATA_BIT = 7;

  // Per-cycle record of one command's response wipe
  int unsigned wipe_lane_cycle;
  int unsigned wipe_lanes;
  int wipe_regs_last;
  int wipe_rows_last;
  int wipe_first_write;
  logic [7:0] wipe_regs_seen;
  logic wipe_rdata_at_bound;
  int unsigned wipe_ro_active;

  // Enroll, reconstruct with a pass, then with a wrong tag, and an RO enroll and
  // reconstruct, each wiped in time
  task test_wipe();
    start_device(0);
    wipe_command("enroll", OP_ENROLL);
    wipe_command("recon", OP_RECONSTRUCT);
    run_step_flip("fail.flip");
    wipe_command("fail", OP_RECONSTRUCT);
    run_step_flip("fail.restore");
    do_reconstruct("after");

    // The same for an RO enroll and an RO reconstruct
    env.command_limit = RO_COMMAND_LIMIT;
    fork
      watch_ro();
    join_none
    use_ro_device(0);
    env.select_source(1'b1, exp.get_int("roenroll.gate"));
    wipe_command("roenroll", OP_ENROLL, 1'b1);
    wipe_command("rorecon", OP_RECONSTRUCT, 1'b1);
  endtask

  // Run one command while every cycle of its response wipe is recorded, then check it
  task automatic wipe_command(string name, logic [3:0] opcode, bit ro_source = 1'b0);
    bit enroll = opcode == OP_ENROLL;
    int unsigned regs_bound = enroll ? WIPE_REGS_ENROLL : WIPE_REGS_RECONSTRUCT;
    int unsigned rows_bound = enroll ? WIPE_ROWS_ENROLL : WIPE_ROWS_RECONSTRUCT;
    int unsigned rdata_bound = enroll ? WIPE_RDATA_ENROLL : WIPE_RDATA_RECONSTRUCT;
    watch_on = 1'b1;
    fork
      watch_response_wipe(rdata_bound);
      begin
        if (ro_source) begin
          int unsigned kdf_before = kdf_ends;
          ro_command(name, opcode);
          check_kdf_ends(name, kdf_before, exp.get({name, ".status"}));
        end else if (enroll) do_enroll(name);
        else do_reconstruct(name);
        watch_on = 1'b0;
      end
    join
    fault.secret_watch = 1'b0;

    igp_check::equal({name, ": last response lanes taken"}, wipe_lanes, 1);
    $display("[%0d] %s: registers last set in cycle %0d (bound %0d), rows in cycle %0d (bound %0d)",
             ctl.cycle, name, wipe_regs_last, regs_bound, wipe_rows_last, rows_bound);
    igp_check::require($sformatf("%s: registers %02h set %0d cycles after the last lane",
                                 name, wipe_regs_seen, wipe_regs_last),
                       wipe_regs_last < int'(regs_bound));
    igp_check::require($sformatf("%s: work RAM rows set %0d cycles after the last lane",
                                 name, wipe_rows_last), wipe_rows_last < int'(rows_bound));
    igp_check::equal($sformatf("%s: read data register %0d cycles after the last lane", name,
                               rdata_bound), wipe_rdata_at_bound, 1'b0);
    igp_check::equal({name, ": cycles with an RO port output set after the last lane"},
                     wipe_ro_active, 0);
    if (enroll) begin
      $display("[%0d] %s: first NVM write %0d cycles after the last response lane", ctl.cycle,
               name, wipe_first_write);
      igp_check::require({name, ": record written after the last lane"}, wipe_first_write > 0);
      igp_check::require($sformatf("%s: rows set in cycle %0d, first write in cycle %0d", name,
                                   wipe_rows_last, wipe_first_write),
                         wipe_rows_last < wipe_first_write);
    end
  endtask

  // From the last response lane until the command ends, note the last cycle with
  // a secret register or row set and the first NVM write
  task automatic watch_response_wipe(int unsigned rdata_bound);
    wipe_lanes = 0;
    wipe_regs_last = -1;
    wipe_rows_last = -1;
    wipe_first_write = -1;
    wipe_regs_seen = '0;
    wipe_rdata_at_bound = 1'bx;
    wipe_ro_active = 0;
    while (watch_on) begin
      @(posedge ctl.clk);
      if (wipe_lanes > 0) begin
        int offset = int'(ctl.cycle - wipe_lane_cycle);
        logic [7:0] regs = fault.secret_set;
        regs[SECRET_RDATA_BIT] = 1'b0;
        if (regs != 0) begin
          wipe_regs_last = offset;
          wipe_regs_seen |= regs;
        end
        if (offset > 0 && fault.secret_rows_set != 0) wipe_rows_last = offset;
        if (offset == int'(rdata_bound)) wipe_rdata_at_bound = fault.secret_set[SECRET_RDATA_BIT];
        if (env.ro.vif.pwr_req !== 1'b0 || env.ro.vif.run !== 1'b0 || env.ro.vif.cs !== 1'b0 ||
            env.ro.vif.group !== '0 || env.ro.vif.pair !== '0)
          wipe_ro_active++;
        if (wipe_first_write < 0 && env.nvm.vif.htrans === HTRANS_NONSEQ &&
            env.nvm.vif.hwrite === 1'b1)
          wipe_first_write = offset;
      end
      if (fault.kdf_last_lane === 1'b1) begin
        wipe_lanes++;
        wipe_lane_cycle = ctl.cycle;
        fault.secret_watch = 1'b1;
      end
    end
  endtask

  // 9. Reset in mid-command, the wipe and the first APB access

  task test_reset();
    logic [31:0] data;
    int unsigned first;
    int unsigned wipe_seen = 0;
    int unsigned start;

    // An access started in reset completes after it
    use_device(0);
    env.wait_wipe();
    ctl.rst_n <= 1'b0;
    env.cycles(3);
    fork
      apb.read_check("ID read across reset", REG_ID, ID_VALUE);
      begin
        env.cycles(6);
        ctl.rst_n <= 1'b1;
      end
    join
    env.wait_wipe();

    // An access whose ready cycle has i_rst_n low completes there, and the reset clears
    // what it wrote
    ready_in_reset("ri.write", 1'b1, REG_INTR_ENABLE, 32'h7, 32'h0);
    apb.read_check("ri.write: INTR_ENABLE after the reset", REG_INTR_ENABLE, 32'h0);
    ready_in_reset("ri.read", 1'b0, REG_ID, 32'h0, ID_VALUE);
    env.wait_wipe();

    // An access phase that starts in the first cycle after reset waits one more cycle,
    // because the register front end leaves reset one cycle after the port
    late_access();
    env.wait_wipe();

    // Access in the first cycle after reset, wipe before the first command
    env.nvm_base = 32'h0;
    load_record("nvm");
    ctl.rst_n <= 1'b0;
    env.cycles(5);
    ctl.rst_n <= 1'b1;
    start = ctl.cycle;
    apb.read_check("STATUS in the first cycle after reset", REG_STATUS, 32'h0000_0400);
    apb.read_check("ID after reset", REG_ID, ID_VALUE);
    env.use_readout("aborted_recon");
    push_check("aborted_recon", OP_RECONSTRUCT, 3'd0, 4'd0, 4'd0, 1'b0);
    do begin
      apb.read(REG_STATUS, data);
      if (igp_regs::wipe_busy(data)) wipe_seen = ctl.cycle;
      igp_check::require("no power request during the wipe",
                         !igp_regs::wipe_busy(data) || env.puf.vif.pwr_req !== 1'b1);
    end while (igp_regs::wipe_busy(data));
    $display("[%0d] wipe ended %0d cycles after reset", ctl.cycle, wipe_seen - start);
    igp_check::require($sformatf("wipe of %0d cycles", wipe_seen - start),
                       wipe_seen - start >= SPEC_WRAM_ROWS - 8);

    // Reset in the middle of the fetch
    first = env.nvm.log.size();
    wait_beats(first, 200);
    reset_release(4);
    apb.read_check("STATUS in the first cycle after reset in fetch", REG_STATUS, 32'h0000_0400);
    env.nvm_base = 32'h0004_0000;
    load_record("nvm");
    env.wait_wipe();
    env.configure();
    env.check_vault("after reset in fetch", 32'h0);
    do_reconstruct("after_recon");
    do_derive("after_recon.derive");
    do_sideload("after_recon.sideload");

    // Reset in the third readout of an enroll
    env.use_readout("aborted_enroll");
    start = env.puf.powerups;
    push_check("aborted_enroll", OP_ENROLL, 3'd0, 4'd0, 4'd0, 1'b0);
    while (env.puf.powerups < start + 3) @(posedge ctl.clk);
    env.cycles(40);
    reset_release(4);
    apb.read_check("STATUS in the first cycle after reset in enroll", REG_STATUS,
                   32'h0000_0400);
    env.wait_wipe();
    env.configure();
    env.check_vault("after reset in enroll", 32'h0);
    do_reconstruct("after_enroll");
    do_derive("after_enroll.derive");
    do_sideload("after_enroll.sideload");
    reset_in_derive();
    reset_in_lock();
  endtask

  // Cycles of an APB access, setup, access and ready
  localparam int unsigned APB_ACCESS_CYCLES = 3;

  // Run one access and drop i_rst_n in its ready cycle. It completes in the usual three
  // cycles without error, and a read returns its value.
  task automatic ready_in_reset(string name, bit write, logic [11:0] addr, logic [31:0] wdata,
                                logic [31:0] expected);
    logic [31:0] data;
    logic slverr;
    int unsigned start = ctl.cycle;
    fork
      apb.access(write, addr, wdata, 4'hf, 3'b001, data, slverr);
      begin
        env.cycles(2);
        ctl.rst_n <= 1'b0;
      end
    join
    $display("[%0d] %s: access with i_rst_n low in its ready cycle took %0d cycles", ctl.cycle,
             name, ctl.cycle - start);
    igp_check::equal({name, ": access cycles"}, ctl.cycle - start, APB_ACCESS_CYCLES);
    igp_check::equal({name, ": PSLVERR"}, slverr, 1'b0);
    if (!write) igp_check::equal({name, ": read data"}, data, expected);
    env.cycles(3);
    ctl.rst_n <= 1'b1;
  endtask

  // Start an access in the last cycle with i_rst_n low, so that its access phase starts
  // in the first cycle after reset
  task automatic late_access();
    logic [31:0] data;
    int unsigned start;
    ctl.rst_n <= 1'b0;
    env.cycles(4);
    start = ctl.cycle;
    fork
      apb.read(REG_ID, data);
      begin
        @(posedge ctl.clk);
        ctl.rst_n <= 1'b1;
      end
    join
    $display("[%0d] late access: setup in the last reset cycle, %0d cycles", ctl.cycle,
             ctl.cycle - start);
    igp_check::equal("late access: cycles", ctl.cycle - start, APB_ACCESS_CYCLES + 1);
    igp_check::equal("late access: read data", data, ID_VALUE);
  endtask

  // Hold reset for a number of cycles and release it, leaving the next cycle free
  // for an access in the first cycle after reset
  task automatic reset_release(int unsigned count);
    ctl.rst_n <= 1'b0;
    env.cycles(count);
    ctl.rst_n <= 1'b1;
  endtask

  // Reset while a derive runs, then push a command in the first cycle after reset
  task reset_in_derive();
    logic [31:0] data;
    logic slverr;
    env.write_label(exp.get("rd.derive.label"));
    push_check("rd.derive", OP_DERIVE, 3'(exp.get_int("rd.derive.slot")), PARENT_ROOT,
               4'(exp.get_int("rd.derive.policy")), 1'b0);
    env.cycles(4);
    apb.read(REG_STATUS, data);
    igp_check::equal("rd.derive: running at the reset", igp_regs::busy(data), 1'b1);
    igp_check::equal("rd.derive: no result before the reset", ctl.irq, 1'b0);
    reset_release(3);
    env.push(OP_DERIVE, 3'(exp.get_int("rd.after.slot")), PARENT_ROOT,
             4'(exp.get_int("rd.after.policy")), slverr);
    igp_check::equal("rd.after: push in the first cycle after reset", slverr, 1'b0);
    apb.read(REG_STATUS, data);
    igp_check::equal("rd.after: wipe after reset", igp_regs::wipe_busy(data), 1'b1);
    igp_check::equal("rd.after: command queued", igp_regs::cmd_count(data), 1);
    env.wait_wipe();
    env.configure();
    wait_results(1);
    pop_check("rd.after", OP_DERIVE, exp.get("rd.after.status"));
    env.check_vault("rd.after", exp.get("rd.after.vault"));
    apb.write(REG_INTR_STATE, 32'h7);
  endtask

  // Reset 0 to 3 cycles after a LOCK push, then read STATUS in the first cycle after
  // it. A LOCK takes a few cycles, so the delays are swept to meet it while it runs.
  task reset_in_lock();
    localparam int unsigned LOCK_DELAYS = 4;
    logic slverr;
    do_reconstruct("rl.recon");
    for (int unsigned delay = 0; delay < LOCK_DELAYS; delay++) begin
      string name = $sformatf("rl.lock, reset %0d cycles after the push", delay);
      env.push(OP_LOCK, 3'd0, 4'd0, 4'd0, slverr);
      igp_check::equal({name, ": push"}, slverr, 1'b0);
      env.cycles(delay);
      reset_release(3);
      apb.read_check({name, ": STATUS in the first cycle after reset"}, REG_STATUS,
                     32'h0000_0400);
      env.wait_wipe();
    end
    env.configure();
    env.check_vault("rl.lock: after reset", 32'h0);
    do_reconstruct("rl.after");
    do_derive("rl.after.derive");
  endtask

  // 10. Derive rules, sideload errors, round-robin and a slot replaced under load

  task test_policy();
    logic [31:0] data;
    start_device(0);
    load_record("nvm");
    run_steps("main");
    run_steps("matrix");
    all_engines();
    all_engines_loop();
    replace_slot();
    run_steps("locked");
    apb.read(REG_STATUS, data);
    igp_check::equal("STATUS.locked", igp_regs::locked(data), 1'b1);
  endtask

  task all_engines();
    int unsigned order[$];
    int unsigned cycle_of[NUM_PORTS];
    int unsigned latency[NUM_PORTS];
    int unsigned first = (env.last_served + 1) % NUM_PORTS;
    logic err[NUM_PORTS];
    logic [255:0] key[NUM_PORTS];
    fork
      env.engine[0].fetch(3'(exp.get_int("all.0.slot")), err[0], key[0], latency[0]);
      env.engine[1].fetch(3'(exp.get_int("all.1.slot")), err[1], key[1], latency[1]);
      env.engine[2].fetch(3'(exp.get_int("all.2.slot")), err[2], key[2], latency[2]);
      env.engine[3].fetch(3'(exp.get_int("all.3.slot")), err[3], key[3], latency[3]);
    join
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      string name = $sformatf("all.%0d", p);
      igp_check::equal({name, ": error"}, err[p], exp.get({name, ".err"}));
      igp_check::equal({name, ": key"}, key[p], exp.get({name, ".key"}));
      cycle_of[p] = env.engine[p].last_ack_cycle;
    end

    // Served from the port after the one served last
    $display("[%0d] round-robin: port %0d first, acknowledges at %0d %0d %0d %0d", ctl.cycle,
             first, cycle_of[0], cycle_of[1], cycle_of[2], cycle_of[3]);
    for (int unsigned k = 1; k < NUM_PORTS; k++) begin
      int unsigned port = (first + k) % NUM_PORTS;
      int unsigned previous = (first + k - 1) % NUM_PORTS;
      igp_check::require($sformatf("round-robin: port %0d served after port %0d", port, previous),
                         cycle_of[port] > cycle_of[previous]);
    end
  endtask

  // Every engine requests again two cycles after each acknowledge for a while
  task all_engines_loop();
    int unsigned acks_before = env.sl_acks_checked;
    fork
      env.engine[0].fetch_loop(3'(exp.get_int("all.0.slot")));
      env.engine[1].fetch_loop(3'(exp.get_int("all.1.slot")));
      env.engine[2].fetch_loop(3'(exp.get_int("all.2.slot")));
      env.engine[3].fetch_loop(3'(exp.get_int("all.3.slot")));
      begin
        env.cycles(200);
        foreach (env.engine[p]) env.engine[p].loop_stop = 1'b1;
      end
    join
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      string name = $sformatf("all.%0d", p);
      igp_check::require($sformatf("%s: acknowledges in the loop", name),
                         env.engine[p].history.size() > 10);
      foreach (env.engine[p].history[k]) begin
        igp_check::equal({name, ": looped error"}, env.engine[p].history[k].err,
                         exp.get({name, ".err"}));
        igp_check::equal({name, ": looped key"}, env.engine[p].history[k].key,
                         exp.get({name, ".key"}));
      end
    end
    $display("[%0d] four engines in a loop: %0d %0d %0d %0d acknowledges, %0d checked", ctl.cycle,
             env.engine[0].history.size(), env.engine[1].history.size(),
             env.engine[2].history.size(), env.engine[3].history.size(),
             env.sl_acks_checked - acks_before);
  endtask

  task replace_slot();
    logic [255:0] old_key = exp.get("replace.old");
    logic [255:0] new_key = exp.get("replace.new");
    logic [31:0] result;
    int unsigned olds = 0;
    int unsigned news = 0;
    int unsigned post_cycle;
    env.write_label(exp.get("replace.label"));
    fork
      env.engine[0].fetch_loop(3'd4);
      begin
        env.cycles(10);
        push_check("replace", OP_DERIVE, 3'(exp.get_int("replace.slot")),
                   4'(exp.get_int("replace.parent")), 4'(exp.get_int("replace.policy")), 1'b0);
        env.wait_result(result);
        post_cycle = env.irq_rise_cycle;
        env.cycles(30);
        env.engine[0].loop_stop = 1'b1;
      end
    join
    igp_check::equal("replace: status", result[7:0], exp.get("replace.status"));
    foreach (env.engine[0].history[k]) begin
      igp_engine::ack_t ack = env.engine[0].history[k];
      igp_check::equal($sformatf("replace: acknowledge %0d error", k), ack.err, 1'b0);
      if (ack.key === new_key) news++;
      else if (ack.key === old_key) olds++;
      else igp_check::require($sformatf("replace: acknowledge %0d carries a mixed key", k), 1'b0);
      if (ack.cycle > post_cycle)
        igp_check::equal($sformatf("replace: acknowledge %0d after the result", k), ack.key,
                         new_key);
    end
    $display("[%0d] replace: %0d old and %0d new keys", ctl.cycle, olds, news);
    igp_check::require("replace: old key served before the derive", olds > 0);
    igp_check::require("replace: new key served after the derive", news > 0);
  endtask

  // 11. RTL and model agree on many responses

  // Outcomes of one level in the agreement tally: first passing trial 0 to 4, a
  // failed decode and a wrong one
  localparam int unsigned OUTCOME_FAILED = SPEC_TRIALS;
  localparam int unsigned OUTCOME_WRONG = SPEC_TRIALS + 1;
  localparam int unsigned OUTCOMES = SPEC_TRIALS + 2;

  task test_agree();
    int unsigned count = exp.get_int("count");
    int unsigned tally[int unsigned];
    int unsigned outcomes[2][SPEC_LEVELS][OUTCOMES];
    int unsigned lengths[$];
    int unsigned limit;
    int unsigned device = 0;
    if ($value$plusargs("count=%d", limit) && limit < count) count = limit;
    foreach (outcomes[d, l, o]) outcomes[d][l][o] = 0;
    start_device(0, 8, 16);
    load_record("nvm");
    for (int unsigned i = 0; i < count; i++) begin
      string name = $sformatf("agree%0d", i);
      logic [7:0] status = exp.get({name, ".status"});
      int unsigned first = env.nvm.log.size();
      if (exp.get_int({name, ".device"}) != device) begin
        device = exp.get_int({name, ".device"});
        use_device(device);
      end
      do_reconstruct(name);
      if (exp.has({name, ".trial1"})) begin
        int unsigned level = exp.get_int({name, ".level"});
        lengths.push_back(window_length(name, first));
        outcomes[device][0][level == 1 ? OUTCOME_WRONG : exp.get_int({name, ".trial1"})]++;
        if (status == ST_ERR_DECODE) outcomes[device][1][OUTCOME_FAILED]++;
        else if (status != ST_OK) outcomes[device][1][OUTCOME_WRONG]++;
        else outcomes[device][1][exp.get_int({name, ".trial2"})]++;
      end
      do_derive({name, ".derive"});
      do_sideload({name, ".sideload"});
      if (tally.exists(status)) tally[status]++;
      else tally[status] = 1;
      if (i % 10 == 9 && lengths.size() > 0)
        $display("[%0d] agree: %0d responses, window %0d cycles", ctl.cycle, i + 1,
                 lengths[lengths.size()-1]);
    end
    $display("agree: %0d responses", count);
    foreach (tally[status]) $display("agree: status %02h in %0d responses", status, tally[status]);
    check_windows("agree", lengths);

    // Outcomes as the model decoded them. Level 1 must reach every trial and a wrong
    // word, level 2 its first trial and a failure.
    for (int unsigned d = 0; d < 2; d++)
      for (int unsigned l = 0; l < SPEC_LEVELS; l++)
        $display("agree: %s: level %0d passed at trial 0 to 4: %0d %0d %0d %0d %0d, failed: %0d, wrong: %0d",
                 d == 0 ? "p_b 0.22" : "drifted", l + 1, outcomes[d][l][0], outcomes[d][l][1],
                 outcomes[d][l][2], outcomes[d][l][3], outcomes[d][l][4],
                 outcomes[d][l][OUTCOME_FAILED], outcomes[d][l][OUTCOME_WRONG]);
    if (count == exp.get_int("count")) begin
      for (int unsigned t = 0; t < SPEC_TRIALS; t++)
        igp_check::require($sformatf("agree: level-1 trial %0d reached", t),
                           outcomes[0][0][t] + outcomes[1][0][t] > 0);
      igp_check::require("agree: wrong level-1 word reached",
                         outcomes[0][0][OUTCOME_WRONG] + outcomes[1][0][OUTCOME_WRONG] > 0);
      igp_check::require("agree: level-2 trial 0 reached", outcomes[0][1][0] + outcomes[1][1][0] > 0);
      igp_check::require("agree: level-2 failure reached",
                         outcomes[0][1][OUTCOME_FAILED] + outcomes[1][1][OUTCOME_FAILED] > 0);
    end
  endtask

  // Window of the reconstruct that fetched from log entry first: last record beat to
  // result. A burst restarted after an ERROR reads its first beats again, so the
  // record is counted by its words, and the last beat must be the record's last word.
  function automatic int unsigned window_length(string name, int unsigned first);
    bit words[logic [31:0]];
    int unsigned outside = 0;
    logic [31:0] last = '0;
    for (int unsigned i = first; i < env.nvm.log.size(); i++) begin
      if (env.nvm.log[i].write || env.nvm.log[i].error) continue;
      last = env.nvm.log[i].addr;
      if (last < env.nvm_base || last >= env.nvm_base + 4 * SPEC_RECORD_WORDS) outside++;
      else words[last] = 1'b1;
    end
    igp_check::equal({name, ": record words read before the window"}, words.num(),
                     SPEC_RECORD_WORDS);
    igp_check::equal({name, ": NVM reads outside the record"}, outside, 0);
    igp_check::equal({name, ": address of the last record beat"}, last,
                     env.nvm_base + 4 * (SPEC_RECORD_WORDS - 1));
    igp_check::require({name, ": result after the last record beat"},
                       env.irq_rise_cycle > env.nvm.last_read_cycle);
    return env.irq_rise_cycle - env.nvm.last_read_cycle;
  endfunction

  // Every window of a run has the length of the package, within the specification's limit
  function automatic void check_windows(string what, ref int unsigned lengths[$]);
    int unsigned shortest;
    int unsigned longest;
    igp_check::require($sformatf("%s: package window of %0d cycles over the limit of %0d", what,
                                 igp_spec::window_cycles, SPEC_WINDOW_LIMIT), igp_spec::window_cycles <= SPEC_WINDOW_LIMIT);
    igp_check::require($sformatf("%s: windows measured", what), lengths.size() > 0);
    if (lengths.size() == 0) return;
    shortest = lengths[0];
    longest = lengths[0];
    foreach (lengths[i]) begin
      if (lengths[i] < shortest) shortest = lengths[i];
      if (lengths[i] > longest) longest = lengths[i];
    end
    $display("%s: %0d windows of %0d to %0d cycles", what, lengths.size(), shortest, longest);
    igp_check::require($sformatf("%s: windows of %0d to %0d cycles differ", what, shortest,
                                 longest), shortest == longest);
    igp_check::equal($sformatf("%s: window cycles", what), longest, igp_spec::window_cycles);
    igp_check::require($sformatf("%s: window of %0d cycles over the limit of %0d", what, longest,
                                 SPEC_WINDOW_LIMIT), longest <= SPEC_WINDOW_LIMIT);
  endfunction

  // 12. Commands back to back, full queue, results in order

  task test_backtoback();
    logic [31:0] data;
    start_device(0);
    load_record("nvm");

    // Four results fill the result queue
    for (int unsigned i = 0; i < 4; i++) begin
      string name = $sformatf("fill%0d", i);
      env.write_label(exp.get({name, ".label"}));
      push_check(name, OP_DERIVE, 3'(exp.get_int({name, ".slot"})),
                 4'(exp.get_int({name, ".parent"})), 4'(exp.get_int({name, ".policy"})), 1'b0);
    end
    wait_results(4);

    // Four commands queue behind it, the fifth push is refused
    env.use_readout("queued0");
    push_check("queued0", OP_RECONSTRUCT, 3'd0, 4'd0, 4'd0, 1'b0);
    for (int unsigned i = 1; i < 3; i++) begin
      string name = $sformatf("queued%0d", i);
      env.write_label(exp.get({name, ".label"}));
      push_check(name, OP_DERIVE, 3'(exp.get_int({name, ".slot"})),
                 4'(exp.get_int({name, ".parent"})), 4'(exp.get_int({name, ".policy"})), 1'b0);
    end
    push_check("queued3", OP_LOCK, 3'd0, 4'd0, 4'd0, 1'b0);
    push_check("fifth push", OP_DERIVE, 3'd6, PARENT_ROOT, 4'h4, 1'b1);
    hold_check();
    apb.read(REG_STATUS, data);
    igp_check::equal("STATUS.cmd_count with a full queue", igp_regs::cmd_count(data), 4);
    igp_check::equal("STATUS.res_count with a full queue", igp_regs::res_count(data), 4);

    // Results in push order
    for (int unsigned i = 0; i < 4; i++) begin
      string name = $sformatf("fill%0d", i);
      pop_check(name, OP_DERIVE, exp.get({name, ".status"}));
    end
    wait_results(4);
    pop_check("queued0", OP_RECONSTRUCT, exp.get("queued0.status"));
    pop_check("queued1", OP_DERIVE, exp.get("queued1.status"));
    pop_check("queued2", OP_DERIVE, exp.get("queued2.status"));
    pop_check("queued3", OP_LOCK, exp.get("queued3.status"));
    apb.read(REG_RESULT, data);
    igp_check::equal("RESULT of an empty queue", data[31], 1'b0);
    do_sideload("sideload");
    apb.read(REG_STATUS, data);
    igp_check::equal("STATUS.locked", igp_regs::locked(data), 1'b1);
    refused_accesses();
  endtask

  // Check that no command starts while the result queue is full
  task hold_check();
    localparam int unsigned HOLD_CYCLES = 3000;
    int unsigned active = 0;
    logic [31:0] data;
    repeat (HOLD_CYCLES) begin
      @(posedge ctl.clk);
      if (env.puf.vif.pwr_req !== 1'b0 || env.ent.vif.req !== 1'b0 ||
          env.nvm.vif.htrans !== HTRANS_IDLE)
        active++;
    end
    igp_check::equal("full result queue: cycles with a PUF, entropy or AHB request", active, 0);
    apb.read(REG_STATUS, data);
    igp_check::equal("full result queue: STATUS.busy", igp_regs::busy(data), 1'b0);
    $display("[%0d] full result queue: no command started in %0d cycles", ctl.cycle,
             HOLD_CYCLES);
  endtask

  // Field checks of CMD and the access rules of the register port
  task refused_accesses();
    logic [31:0] data;
    logic slverr;
    for (int unsigned i = 0; i < exp.get_int("pushes"); i++) begin
      string name = $sformatf("push%0d", i);
      logic refused = exp.get({name, ".refused"}) != 0;
      env.wait_idle();
      push_check(name, 4'(exp.get_int({name, ".opcode"})), 3'd1,
                 4'(exp.get_int({name, ".parent"})), 4'h4, refused);
      apb.read(REG_STATUS, data);
      igp_check::equal({name, ": queued commands"}, igp_regs::cmd_count(data) +
                       igp_regs::busy(data) + igp_regs::res_count(data) > 0, !refused);
      if (!refused) begin
        wait_results(1);
        apb.read(REG_RESULT, data);
        igp_check::equal({name, ": result after LOCK"}, data[7:0], exp.get({name, ".status"}));
      end
    end

    // A CMD write with partial strobes, an unprivileged read and an unmapped address
    apb.access(1'b1, REG_CMD, igp_regs::cmd(OP_LOCK, 3'd0, 4'd0, 4'd0), 4'h7, 3'b001, data,
               slverr);
    igp_check::equal("CMD with partial strobes", slverr, 1'b1);
    apb.access(1'b0, REG_ID, 32'h0, 4'h0, 3'b000, data, slverr);
    igp_check::equal("unprivileged read: PSLVERR", slverr, 1'b1);
    igp_check::equal("unprivileged read: data", data, 32'h0);
    apb.access(1'b0, UNMAPPED_ADDR, 32'h0, 4'h0, 3'b001, data, slverr);
    igp_check::equal("read outside the map: PSLVERR", slverr, 1'b1);
    apb.read(REG_STATUS, data);
    igp_check::equal("no command after the refused accesses", igp_regs::cmd_count(data), 0);
    igp_check::equal("no result after the refused accesses", igp_regs::res_count(data), 0);
  endtask

  // 13. Forced state faults clear the vault, and reset wipes the work RAM

  task test_fault();
    env.nvm_base = 32'h0;
    start_device(0);
    do_enroll("enroll");
    inject("fault0", FAULT_VAULT_STATE, CAUSE_FSM, CAUSE_FSM | CAUSE_RECOV);
    inject("fault1", FAULT_DISPATCH_COPY, CAUSE_MISMATCH, 32'hffff_ffff);
    inject("fault2", FAULT_VAULT_COPY, CAUSE_MISMATCH, 32'hffff_ffff);
    reset_in_enroll();
    reset_in_reconstruct();
  endtask

  // Ask the testbench for one fault or peek and wait until it is served
  task automatic request(int unsigned action);
    fault.action = action;
    fault.requests++;
    wait (fault.served == fault.requests);
  endtask

  // Fill two slots, force one state fault and check the fatal alert and the zeroize
  task automatic inject(string name, int unsigned action, logic [31:0] cause,
                        logic [31:0] cause_mask);
    logic [31:0] data;
    int unsigned empty_cycle;
    int unsigned ack_cycle;
    run_steps(name);
    igp_check::equal({name, ": o_alert_fatal before the fault"}, ctl.alert_fatal, 1'b0);
    fault.fatal_allowed = 1'b1;
    watch_on = 1'b1;
    fork
      watch_fault();
      begin
        request(action);
        $display("[%0d] %s: state forced at cycle %0d", ctl.cycle, name, fault.fault_cycle);

        // Vault empty and a sideload refused within the clear limit
        fork
          env.engine[0].fetch_check({name, ": sideload after the fault"}, 3'd0, 1'b1, 256'h0);
          begin
            do begin
              apb.read(REG_VAULT_STATUS, data);
            end while (data != 32'h0 && ctl.cycle - fault.fault_cycle <= ZEROIZE_CLEAR_LIMIT);
            empty_cycle = ctl.cycle;
          end
        join
        ack_cycle = env.engine[0].last_ack_cycle;
        igp_check::equal({name, ": VAULT_STATUS after the fault"}, data, 32'h0);
        igp_check::require($sformatf("%s: vault read empty %0d cycles after the fault", name,
                                     empty_cycle - fault.fault_cycle),
                           empty_cycle - fault.fault_cycle <= ZEROIZE_CLEAR_LIMIT);
        igp_check::require($sformatf("%s: sideload refused %0d cycles after the fault", name,
                                     ack_cycle - fault.fault_cycle),
                           ack_cycle - fault.fault_cycle <= ZEROIZE_CLEAR_LIMIT);
        $display("[%0d] %s: vault empty after %0d cycles, sideload refused after %0d", ctl.cycle,
                 name, empty_cycle - fault.fault_cycle, ack_cycle - fault.fault_cycle);

        // Pushes refused, cause and status show the fatal alert
        push_check({name, ": push after the fault"}, OP_RECONSTRUCT, 3'd0, 4'd0, 4'd0, 1'b1);
        apb.read_check({name, ": ALERT_CAUSE"}, REG_ALERT_CAUSE, cause | CAUSE_SIDELOAD,
                       cause_mask);
        env.check_alert({name, ": refused sideload"}, RECOV_SIDELOAD);
        apb.read(REG_STATUS, data);
        igp_check::equal({name, ": STATUS.fatal"}, data[STATUS_FATAL], 1'b1);
        igp_check::equal({name, ": STATUS.cmd_count"}, igp_regs::cmd_count(data), 0);

        // The zeroize ends, and the vault stays empty
        wait_zeroize(name);
        env.check_vault({name, ": after the zeroize"}, 32'h0);
        apb.read_check({name, ": SLOT_POLICY after the zeroize"}, REG_SLOT_POLICY, 32'h0);
        env.engine[0].fetch_check({name, ": sideload after the zeroize"}, 3'd0, 1'b1, 256'h0);
        push_check({name, ": push after the zeroize"}, OP_DERIVE, 3'd1, PARENT_ROOT, 4'h5, 1'b1);
        apb.read(REG_STATUS, data);
        igp_check::equal({name, ": STATUS.fatal after the zeroize"}, data[STATUS_FATAL], 1'b1);
        env.cycles(50);
        watch_on = 1'b0;
      end
    join
    igp_check::equal({name, ": cycles with a key on a port after the fault"}, watch_keys, 0);
    igp_check::require($sformatf("%s: o_alert_fatal rose %0d cycles after the fault", name,
                                 watch_fatal_rise - fault.fault_cycle),
                       watch_fatal_rise != 0 &&
                       watch_fatal_rise - fault.fault_cycle <= ZEROIZE_CLEAR_LIMIT);
    igp_check::equal({name, ": cycles with o_alert_fatal low after it rose"}, watch_fatal_low, 0);
    $display("[%0d] %s: fatal alert after %0d cycles, %0d cycles watched", ctl.cycle, name,
             watch_fatal_rise - fault.fault_cycle, ctl.cycle - watch_start);

    // Reset clears the alert
    env.reset();
    fault.fatal_allowed = 1'b0;
    igp_check::equal({name, ": o_alert_fatal after reset"}, ctl.alert_fatal, 1'b0);
    apb.read_check({name, ": ALERT_CAUSE after reset"}, REG_ALERT_CAUSE, 32'h0);
    env.wait_wipe();
    env.configure();
  endtask

  // Check every cycle from the fault on: no key on any port, and the fatal alert stays
  task automatic watch_fault();
    watch_keys = 0;
    watch_fatal_rise = 0;
    watch_fatal_low = 0;
    watch_start = ctl.cycle;
    while (watch_on) begin
      @(posedge ctl.clk);
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (env.sl.key[p] !== '0) begin
          if (watch_keys == 0) $display("[%0d] key on port %0d after the fault", ctl.cycle, p);
          watch_keys++;
        end
      end
      if (ctl.alert_fatal === 1'b1 && watch_fatal_rise == 0) watch_fatal_rise = ctl.cycle;
      if (ctl.alert_fatal !== 1'b1 && watch_fatal_rise != 0) watch_fatal_low++;
    end
  endtask

  // Reset in the sixth readout of an enroll, while count rows hold data
  task reset_in_enroll();
    int unsigned start;
    env.use_readout("aborted_enroll");
    start = env.puf.powerups;
    push_check("aborted_enroll", OP_ENROLL, 3'd0, 4'd0, 4'd0, 1'b0);
    while (env.puf.powerups < start + 6) @(posedge ctl.clk);
    env.cycles(40);
    reset_and_wipe("aborted_enroll", "after_enroll");
    env.configure();
  endtask

  // Reset inside the window of a reconstruct, after its shares and the record are stored
  task reset_in_reconstruct();
    int unsigned first = env.nvm.log.size();
    env.use_readout("aborted_recon");
    push_check("aborted_recon", OP_RECONSTRUCT, 3'd0, 4'd0, 4'd0, 1'b0);
    wait_beats(first, SPEC_RECORD_WORDS);
    env.cycles(300);
    reset_and_wipe("aborted_recon", "after_recon");
    env.configure();
    do_derive("after_recon.derive");
    do_sideload("after_recon.sideload");
  endtask

  // Reset, push a reconstruct at once and check that it waits for the wipe of every row
  task automatic reset_and_wipe(string aborted, string name);
    logic [31:0] data;
    logic [31:0] result;
    int unsigned wipes;
    int unsigned release_cycle;
    int unsigned entropy_before;
    logic [7:0] status = exp.get({name, ".status"});

    // Work RAM rows that hold data of the aborted command
    request(FAULT_COUNT_ROWS);
    $display("[%0d] %s: %0d work RAM rows hold data before the reset", ctl.cycle, aborted,
             fault.rows_set);
    igp_check::require({aborted, ": work RAM holds data before the reset"}, fault.rows_set > 0);
    wipes = fault.wipes;

    ctl.rst_n <= 1'b0;
    env.cycles(4);
    ctl.rst_n <= 1'b1;
    @(posedge ctl.clk);
    release_cycle = ctl.cycle;
    entropy_before = env.ent.delivered;
    watch_on = 1'b1;
    fork
      watch_wipe(name);
      begin
        apb.read(REG_STATUS, data);
        igp_check::equal({name, ": STATUS.wipe_busy after reset"}, igp_regs::wipe_busy(data),
                         1'b1);
        env.use_readout(name);
        push_check(name, OP_RECONSTRUCT, 3'd0, 4'd0, 4'd0, 1'b0);
        apb.write(REG_INTR_ENABLE, 32'h1 << INTR_RESULT);
        apb.read(REG_STATUS, data);
        igp_check::equal({name, ": STATUS.wipe_busy after the push"}, igp_regs::wipe_busy(data),
                         1'b1);
        igp_check::equal({name, ": command waits in the queue"}, igp_regs::cmd_count(data), 1);
        wait (!watch_on);
      end
    join

    // Nothing ran during the wipe, and it left every row zero
    igp_check::equal({name, ": cycles with a PUF, AHB or entropy request in the wipe"},
                     watch_early, 0);
    igp_check::require($sformatf("%s: wipe of %0d cycles", name, watch_wipe_end - release_cycle),
                       watch_wipe_end - release_cycle >= SPEC_WRAM_ROWS);
    igp_check::require($sformatf("%s: command started %0d cycles after the wipe", name,
                                 watch_active - watch_wipe_end),
                       watch_active >= watch_wipe_end);
    igp_check::equal({name, ": wipes ended after reset"}, fault.wipes - wipes, 1);
    if (fault.wipes - wipes == 1) begin
      igp_check::equal({name, ": work RAM rows set after the wipe"}, fault.rows_after_wipe, 0);
      $display("[%0d] %s: wipe ended %0d cycles after reset, %0d of %0d rows set", ctl.cycle,
               name, fault.wipe_end_cycle - release_cycle, fault.rows_after_wipe, SPEC_WRAM_ROWS);
    end

    // Count again once the command has started, long before its first RAM write
    request(FAULT_COUNT_ROWS);
    igp_check::equal({name, ": work RAM rows set as the command starts"}, fault.rows_set, 0);

    // The queued reconstruct then runs as usual
    env.wait_result(result);
    igp_check::equal({name, ": result opcode"}, result[11:8], OP_RECONSTRUCT);
    igp_check::equal({name, ": result status"}, result[7:0], status);
    if (status == ST_OK)
      igp_check::equal({name, ": entropy words"}, env.ent.delivered - entropy_before, DRAW_WORDS);
    env.check_vault(name, exp.get({name, ".vault"}));
    $display("[%0d] %s: status %02h", ctl.cycle, name, result[7:0]);
  endtask

  // Watch the ports from reset until the queued command shows activity after the wipe
  task automatic watch_wipe(string name);
    bit active;
    watch_early = 0;
    watch_wipe_end = 0;
    watch_active = 0;
    watch_start = ctl.cycle;
    while (watch_on) begin
      @(posedge ctl.clk);
      active = env.puf.vif.pwr_req === 1'b1 || env.nvm.vif.htrans !== HTRANS_IDLE ||
          env.ent.vif.req === 1'b1;
      if (fault.wipe_busy !== 1'b0) begin
        if (active && watch_early == 0) $display("[%0d] %s: request in the wipe", ctl.cycle, name);
        if (active) watch_early++;
      end else begin
        if (watch_wipe_end == 0) watch_wipe_end = ctl.cycle;
        if (active) begin
          watch_active = ctl.cycle;
          watch_on = 1'b0;
        end
      end
      if (ctl.cycle - watch_start > WIPE_WATCH_LIMIT) $fatal(1, "%s: command never started", name);
    end
  endtask
  // Anti-aging tests
  `include "igp_age_test.svh"
  `include "igp_age_abort_test.svh"

  // Ring-oscillator tests
  `include "igp_ro_test.svh"

  // Unit status faults
  `include "igp_status_fault_test.svh"

  // RO agreement with the model
  `include "igp_ro_agree_test.svh"

  // RO abort points and readout failures
  `include "igp_ro_cover_test.svh"

  // Decoder pair, window check and unit status flips
  `include "igp_pair_test.svh"
  // One-cycle resets in mid-readout
  `include "igp_reset_mid_test.svh"

  // Masked Keccak clears, keystream seed draws and derive leakage
  `include "igp_mask_test.svh"

  // Generalized concatenated code: injected errors and decode step aborts
  `include "igp_gc_test.svh"
  // Keystream check
  `include "igp_keystream_test.svh"

  // Measurement register and attest commands
  `include "igp_attest_test.svh"

  // Sideload traffic through a zeroize
  `include "igp_zeroize_sl_test.svh"

  // Power-switch acknowledges that the block did not ask for
  `include "igp_power_ack_test.svh"
endclass
