// Keystream check test

  // Deposits and the commands they land in, as gen_keystream.py numbers them
  localparam int unsigned STREAM_ZERO = 1;
  localparam int unsigned STREAM_UNSEEDED = 2;
  localparam int unsigned COMMAND_ENROLL = 1;
  localparam int unsigned COMMAND_WINDOW = 2;
  localparam int unsigned COMMAND_DERIVE = 3;
  localparam int unsigned COMMAND_READOUT = 4;
  localparam int unsigned MODE_ANY = 0;
  localparam int unsigned MODE_DIGEST = 1;
  localparam int unsigned MODE_KDF = 2;
  localparam int unsigned MODE_HMAC = 3;

  // Requests that arm a deposit at a Keccak busy cycle or make it at once
  localparam int unsigned FAULT_STREAM_ARM = 48;
  localparam int unsigned FAULT_STREAM_NOW = 49;

  localparam logic [31:0] CAUSE_KEYSTREAM = 32'h0010_0000;

  // Outside a window the cause and the fatal alert come by the fourth cycle after the
  // faulty cycle
  localparam int unsigned STREAM_ALERT_DELAY = 4;
  localparam int unsigned STREAM_WAIT_LIMIT = 400000;
  localparam int unsigned IDLE_STREAM_CYCLES = 2000;
  localparam int unsigned LOOP_LEAD = 8;
  localparam int unsigned LOOP_TAIL = 16;

  function automatic string deposit_name(int unsigned deposit);
    case (deposit)
      STREAM_ZERO: return "zero state";
      STREAM_UNSEEDED: return "seeded flag dropped";
      default: return "zero state and seeded flag dropped";
    endcase
  endfunction

  function automatic string mode_name(logic [1:0] mode);
    case (mode)
      KM_DIGEST: return "digest";
      KM_KDF: return "KDF";
      KM_HMAC: return "HMAC";
      default: return "derive";
    endcase
  endfunction

  // Count the busy cycles of one Keccak mode up to the deposit, or of any
  task automatic stream_count_mode(int unsigned mode);
    fault.stream_any = mode == MODE_ANY;
    case (mode)
      MODE_DIGEST: fault.stream_mode = KM_DIGEST;
      MODE_KDF: fault.stream_mode = KM_KDF;
      default: fault.stream_mode = KM_HMAC;
    endcase
  endtask

  // Check that the deposit landed in its mode
  task automatic check_deposit_mode(string run, int unsigned mode);
    if (mode == MODE_ANY) return;
    igp_check::equal({run, ": Keccak mode in the deposit cycle"}, fault.deposit_mode,
                     fault.stream_mode);
  endtask

  task test_keystream();
    int unsigned lengths[$];
    int unsigned points = exp.get_int("points");
    start_watches();
    start_device(0, ABORT_SETTLE, PWR_OFF_RESET);
    load_record("nvm");
    pair_checked_root("start", lengths);
    for (int unsigned i = 0; i < points; i++) begin
      string name = $sformatf("ks%0d", i);
      int unsigned command = exp.get_int({name, ".command"});
      if (command == COMMAND_ENROLL || command == COMMAND_DERIVE)
        stream_outside(name, command, exp.get_int({name, ".mode"}), exp.get_int({name, ".busy"}),
                       -1, 1'b0);
      else stream_window(name, command, lengths);
      if (command == COMMAND_ENROLL) do_enroll({name, ".enroll"});
      pair_checked_root({name, ".after"}, lengths);
    end
    stream_idle("idle", lengths);
    check_pair_windows("keystream", lengths);
  endtask

  // Deposits in the last busy cycle of a derive and in the one before it

  int unsigned busy_seen = 0;

  task automatic count_busy();
    forever begin
      @(posedge ctl.clk);
      if (fault.keccak_busy === 1'b1) busy_seen++;
    end
  endtask

  task test_keystream_end();
    int unsigned lengths[$];
    int unsigned points = exp.get_int("points");
    int unsigned derive_busy;
    start_watches();
    fork
      count_busy();
    join_none
    start_device(0, ABORT_SETTLE, PWR_OFF_RESET);
    load_record("nvm");
    do_reconstruct("start");

    // Count the busy cycles of a reference derive
    derive_busy = busy_seen;
    do_derive("start.derive");
    derive_busy = busy_seen - derive_busy;
    $display("[%0d] start.derive: Keccak unit busy for %0d cycles", ctl.cycle, derive_busy);
    do_sideload("start.sideload");
    for (int unsigned i = 0; i < points; i++) begin
      string name = $sformatf("ke%0d", i);
      int unsigned back = exp.get_int({name, ".back"});
      stream_outside(name, COMMAND_DERIVE, MODE_ANY, derive_busy - back,
                     exp.get_int({name, ".phase"}), back == 0);
      if (back < 2) end_offsets[back] |= ack_offsets;
      pair_checked_root({name, ".after"}, lengths);
    end
    check_pair_windows("keystream_end", lengths);

    // The phases must put an acknowledge in each of the first four cycles from the
    // deposit, in the last busy cycle and in the one before
    for (int unsigned back = 0; back < 2; back++) begin
      $display("keystream_end: deposits %0d busy cycles before the end: acknowledges at offsets %b",
               back, end_offsets[back]);
      igp_check::equal($sformatf("keystream_end: acknowledges at offsets 0 to 3 of deposits %0d before the end",
                                 back), end_offsets[back][3:0], 4'hf);
    end
  endtask

  // Acknowledges of the slot loop by their cycle from the deposit
  logic [7:0] ack_offsets;
  logic [7:0] end_offsets[2] = '{8'h0, 8'h0};

  // Deposit in a busy Keccak cycle of an enroll or a derive. The cause and the fatal
  // alert come by the fourth cycle after it, and the zeroize empties the vault. The
  // command ends without a result, except a derive faulted in its last busy cycle,
  // which posts OK. With a phase of 0 or more, the engine of the derive's port asks
  // for its slot again and again from a few busy cycles before the deposit, and no
  // acknowledge from the deposit on may carry a key, except one in the post cycle of
  // a posting derive, whose key must be the model's.
  task automatic stream_outside(string name, int unsigned command, int unsigned mode,
                                int unsigned busy, int phase, bit posts);
    string run = {name, ".run"};
    int unsigned deposit = exp.get_int({name, ".deposit"});
    int unsigned start;
    int unsigned faulty;
    int unsigned cause_cycle;
    int unsigned empty_cycle;
    logic [31:0] data;
    bit slot_loop = phase >= 0;
    int unsigned slot = 0;
    int unsigned port = 0;

    fault.fatal_allowed = 1'b1;
    fatal_rise_cycle = 0;
    ctl.zeroize_window <= 1'b1;
    fault.target = deposit;
    fault.trigger_at = busy;
    stream_count_mode(mode);
    request(FAULT_STREAM_ARM);

    if (command == COMMAND_ENROLL) begin
      env.use_readout(run);
      push_check(run, OP_ENROLL, 3'd0, 4'd0, 4'd0, 1'b0);
    end else begin
      env.ent.seek(exp.get_int({run, ".entropy_at"}));
      env.write_label(exp.get({run, ".label"}));
      push_check(run, OP_DERIVE, 3'(exp.get_int({run, ".slot"})),
                 4'(exp.get_int({run, ".parent"})), 4'(exp.get_int({run, ".policy"})), 1'b0);
    end

    // Ask for the derive's slot from a busy cycle a few before the deposit. The busy
    // cycles at the end of a derive are consecutive, so the phase moves the
    // acknowledges one cycle at a time.
    if (slot_loop) begin
      slot = exp.get_int({run, ".slot"});
      port = exp.get_int({run, ".policy"}) % NUM_PORTS;
      fork
        begin
          int unsigned from = busy_seen;
          while (busy_seen - from + LOOP_LEAD < busy + phase) @(posedge ctl.clk);
          env.engine[port].fetch_loop(3'(slot));
        end
      join_none
    end

    // Wait for the deposit
    start = ctl.cycle;
    while (fault.fired !== 1'b1) begin
      @(posedge ctl.clk);
      if (ctl.irq === 1'b1) $fatal(1, "%s: result before the deposit", run);
      if (ctl.cycle - start > STREAM_WAIT_LIMIT) $fatal(1, "%s: deposit never made", run);
    end
    env.puf.note_abort();
    faulty = fault.first_busy;
    igp_check::equal({run, ": Keccak unit busy in the deposit cycle"}, fault.deposit_busy, 1'b1);
    igp_check::equal({run, ": first busy cycle from the deposit"}, faulty, fault.fault_cycle);
    check_deposit_mode(run, mode);
    if (deposit & STREAM_ZERO)
      igp_check::equal({run, ": keystream live before the deposit"}, fault.deposit_live, 1'b1);
    if (deposit & STREAM_UNSEEDED)
      igp_check::equal({run, ": seeded flag set before the deposit"}, fault.deposit_seeded, 1'b1);

    // Cause and alert by the fourth cycle after the faulty cycle
    wait_cycle(faulty + STREAM_ALERT_DELAY - APB_SAMPLE_DELAY);
    cause_cycle = ctl.cycle + APB_SAMPLE_DELAY;
    apb.read(REG_ALERT_CAUSE, data);
    $display("[%0d] %s: %s in cycle %0d of the %s, o_alert_fatal rose in cycle %0d, ALERT_CAUSE %08h in cycle %0d",
             ctl.cycle, run, deposit_name(deposit), faulty, mode_name(fault.deposit_mode),
             fatal_rise_cycle, data, cause_cycle);
    igp_check::equal($sformatf("%s: ALERT_CAUSE.keystream %0d cycles after the faulty cycle", run,
                               cause_cycle - faulty), data & CAUSE_KEYSTREAM, CAUSE_KEYSTREAM);
    igp_check::require($sformatf("%s: o_alert_fatal rose in cycle %0d, faulty cycle %0d", run,
                                 fatal_rise_cycle, faulty),
                       fatal_rise_cycle != 0 && fatal_rise_cycle >= faulty &&
                       fatal_rise_cycle <= faulty + STREAM_ALERT_DELAY);
    if (slot_loop) end_loop(run, port, faulty, posts);

    // Vault emptied, sideloads refused and no key on a port from then on
    watch_on = 1'b1;
    fork
      watch_fault();
      begin
        fork
          env.engine[0].fetch_check({run, ": sideload after the alert"}, 3'd0, 1'b1, 256'h0);
          begin
            do begin
              apb.read(REG_VAULT_STATUS, data);
            end while (data != 32'h0 && ctl.cycle - faulty <= ZEROIZE_CLEAR_LIMIT);
            empty_cycle = ctl.cycle;
          end
        join
        igp_check::equal({run, ": VAULT_STATUS after the alert"}, data, 32'h0);
        igp_check::require($sformatf("%s: vault read empty %0d cycles after the faulty cycle", run,
                                     empty_cycle - faulty),
                           empty_cycle - faulty <= ZEROIZE_CLEAR_LIMIT);

        // The zeroize ends the command without a result, or keeps the derive's OK
        wait_zeroize(run);
        env.cycles(50);
        apb.read_check({run, ": DISCARDED"}, REG_DISCARDED, posts ? 32'd0 : 32'd1);
        apb.read(REG_STATUS, data);
        igp_check::equal({run, ": STATUS.res_count"}, igp_regs::res_count(data), posts ? 1 : 0);
        igp_check::equal({run, ": STATUS.fatal"}, data[STATUS_FATAL], 1'b1);
        apb.read(REG_INTR_STATE, data);
        igp_check::equal({run, ": INTR_STATE.result"}, data[INTR_RESULT], posts);
        if (posts) begin
          pop_check(run, OP_DERIVE, ST_OK);
          apb.write(REG_INTR_STATE, 32'h1 << INTR_RESULT);
        end
        apb.read(REG_RESULT, data);
        igp_check::equal({run, ": RESULT valid"}, data[31], 1'b0);
        apb.read_check({run, ": ALERT_CAUSE fatal causes"}, REG_ALERT_CAUSE, CAUSE_KEYSTREAM,
                       CAUSE_FATAL_ALL);
        env.check_vault(run, exp.get({run, ".vault"}));
        apb.read_check({run, ": SLOT_POLICY"}, REG_SLOT_POLICY, 32'h0);
        igp_check::equal({run, ": PUF power request"}, env.puf.vif.pwr_req, 1'b0);
        igp_check::equal({run, ": entropy request"}, env.ent.vif.req, 1'b0);

        // Commands refused until reset
        push_check({run, ": enroll after the alert"}, OP_ENROLL, 3'd0, 4'd0, 4'd0, 1'b1);
        push_check({run, ": reconstruct after the alert"}, OP_RECONSTRUCT, 3'd0, 4'd0, 4'd0, 1'b1);
        push_check({run, ": derive after the alert"}, OP_DERIVE, 3'd1, PARENT_ROOT, 4'h5, 1'b1);
        env.check_no_keys(run);
        env.cycles(20);
        watch_on = 1'b0;
      end
    join
    igp_check::equal({run, ": cycles with a key on a port after the alert"}, watch_keys, 0);
    igp_check::equal({run, ": cycles with o_alert_fatal low after it rose"}, watch_fatal_low, 0);
    stream_reset(run);
  endtask

  // Deposit inside a reconstruct window, in a busy cycle, or in the readout while the
  // seeded generator waits. Either way the window runs to its length and posts
  // ERR_FAULT with the keystream and fault causes.
  task automatic stream_window(string name, int unsigned command, ref int unsigned lengths[$]);
    string run = {name, ".run"};
    int unsigned deposit = exp.get_int({name, ".deposit"});
    int unsigned mode = exp.get_int({name, ".mode"});
    int unsigned first = env.nvm.log.size();
    int unsigned opening;
    int unsigned seeds = fault.seed_dones;
    logic [31:0] data;

    ctl.zeroize_window <= 1'b1;
    fault.target = deposit;
    if (command == COMMAND_WINDOW) begin
      fault.trigger_at = exp.get_int({name, ".busy"});
      stream_count_mode(mode);
      request(FAULT_STREAM_ARM);
      fatal_command(run, OP_RECONSTRUCT, 1'b1, CAUSE_FAULT | CAUSE_KEYSTREAM, lengths);
    end else begin
      fork
        fatal_command(run, OP_RECONSTRUCT, 1'b1, CAUSE_FAULT | CAUSE_KEYSTREAM, lengths);
        begin
          int unsigned start = ctl.cycle;
          while (fault.seed_dones == seeds || env.puf.vif.pwr_req !== 1'b1) begin
            @(posedge ctl.clk);
            if (ctl.cycle - start > STREAM_WAIT_LIMIT) $fatal(1, "%s: no seeded readout", run);
          end
          env.cycles(READOUT_FLIP_DELAY);
          deposit_now();
          apb.read(REG_ALERT_CAUSE, data);
          igp_check::equal({run, ": ALERT_CAUSE after the deposit in the readout"}, data, 32'h0);
        end
      join
    end
    opening = env.nvm.last_read_cycle;
    $display("[%0d] %s: %s in cycle %0d (%s), first busy cycle %0d, window opened in cycle %0d",
             ctl.cycle, run, deposit_name(deposit), fault.fault_cycle,
             fault.deposit_busy ? {"Keccak busy in the ", mode_name(fault.deposit_mode)} :
             "Keccak idle", fault.first_busy, opening);
    if (deposit & STREAM_ZERO)
      igp_check::equal({run, ": keystream live before the deposit"}, fault.deposit_live, 1'b1);
    if (deposit & STREAM_UNSEEDED)
      igp_check::equal({run, ": seeded flag set before the deposit"}, fault.deposit_seeded, 1'b1);
    if (command == COMMAND_WINDOW) begin
      igp_check::equal({run, ": Keccak unit busy in the deposit cycle"}, fault.deposit_busy, 1'b1);
      check_deposit_mode(run, mode);
      igp_check::require({run, ": deposit inside the window"},
                         fault.fault_cycle > opening && fault.fault_cycle < env.irq_rise_cycle);
    end else begin
      igp_check::equal({run, ": Keccak unit busy in the deposit cycle"}, fault.deposit_busy, 1'b0);
      igp_check::require({run, ": deposit before the window"}, fault.fault_cycle < opening);
      igp_check::require($sformatf("%s: first busy cycle %0d after the deposit inside the window",
                                   run, fault.first_busy),
                         fault.first_busy > opening && fault.first_busy < env.irq_rise_cycle);
    end
    ctl.zeroize_window <= 1'b0;
  endtask

  // Zero state and an unseeded generator in an idle block are no fault. The next
  // command seeds the generator before the Keccak unit is busy again.
  task automatic stream_idle(string name, ref int unsigned lengths[$]);
    int unsigned fatal_cycles = 0;
    int unsigned busy_cycles = 0;
    logic [31:0] data;
    pair_checked_root({name, ".before"}, lengths);
    env.wait_idle();
    fault.target = STREAM_ZERO | STREAM_UNSEEDED;
    deposit_now();
    igp_check::equal({name, ": Keccak unit busy in the deposit cycle"}, fault.deposit_busy, 1'b0);
    igp_check::equal({name, ": keystream cleared before the deposit"}, fault.deposit_live, 1'b0);
    repeat (IDLE_STREAM_CYCLES) begin
      @(posedge ctl.clk);
      if (ctl.alert_fatal !== 1'b0) fatal_cycles++;
      if (fault.keccak_busy !== 1'b0) busy_cycles++;
    end
    apb.read(REG_ALERT_CAUSE, data);
    $display("[%0d] %s: %s in cycle %0d, seeded flag %0d before it, ALERT_CAUSE %08h after %0d idle cycles",
             ctl.cycle, name, deposit_name(fault.target), fault.fault_cycle, fault.deposit_seeded,
             data, IDLE_STREAM_CYCLES);
    igp_check::equal({name, ": ALERT_CAUSE in the idle block"}, data, 32'h0);
    igp_check::equal({name, ": cycles with o_alert_fatal high"}, fatal_cycles, 0);
    igp_check::equal({name, ": Keccak busy cycles in the idle block"}, busy_cycles, 0);
    pair_checked_root({name, ".after"}, lengths);
    request(FAULT_CHECKS_ON);
  endtask

  // Stop the slot loop and check the acknowledges from the deposit on. Only the post
  // cycle of a derive faulted in its last busy cycle may carry a key, the model's.
  task automatic end_loop(string run, int unsigned port, int unsigned faulty, bit posts);
    int unsigned keys = 0;
    int unsigned wrong = 0;
    string seen = "";
    env.cycles(LOOP_TAIL);
    env.engine[port].loop_stop = 1'b1;
    env.cycles(LOOP_TAIL);
    ack_offsets = '0;
    foreach (env.engine[port].history[i]) begin
      igp_engine::ack_t ack = env.engine[port].history[i];
      if (ack.cycle < faulty) continue;
      if (ack.cycle - faulty < 8) ack_offsets[ack.cycle - faulty] = 1'b1;
      if (ack.cycle - faulty <= 8)
        seen = {seen, $sformatf(" %0d%s", ack.cycle - faulty, ack.err ? "e" : "k")};
      if (ack.err === 1'b1 && ack.key === '0) continue;
      if (posts && ack.cycle == faulty + 1) begin
        if (ack.err !== 1'b0 || ack.key !== exp.get({run, ".key"})) wrong++;
      end else begin
        keys++;
      end
    end
    $display("[%0d] %s: port %0d acknowledges from the deposit (cycle offset, e error, k key):%s",
             ctl.cycle, run, port, seen);
    igp_check::equal({run, ": acknowledges with a key outside the post cycle"}, keys, 0);
    igp_check::equal({run, ": post cycle acknowledges without the model's key"}, wrong, 0);
  endtask

  // Deposit one cycle after the request
  task automatic deposit_now();
    request(FAULT_STREAM_NOW);
    while (fault.fired !== 1'b1) @(posedge ctl.clk);
  endtask

  // Reset out of the fatal state
  task automatic stream_reset(string name);
    env.reset();
    request(FAULT_CHECKS_ON);
    fault.fatal_allowed = 1'b0;
    ctl.zeroize_window <= 1'b0;
    igp_check::equal({name, ": o_alert_fatal after reset"}, ctl.alert_fatal, 1'b0);
    apb.read_check({name, ": ALERT_CAUSE after reset"}, REG_ALERT_CAUSE, 32'h0);
    env.wait_wipe();
    env.configure(ABORT_SETTLE, PWR_OFF_RESET);
  endtask
