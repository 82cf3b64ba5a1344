  // Share groups of fault.mask_set, as the fault hooks number them
  localparam int unsigned MASK_STATE_BIT = 0;
  localparam int unsigned MASK_CROSS_BIT = 1;
  localparam int unsigned MASK_VAULT_BIT = 5;

  // Stops and stages of top_mask_zero, as gen_mask.py names them
  localparam int unsigned STOP_ZEROIZE = 1;
  localparam int unsigned STOP_RESET = 2;
  localparam int unsigned STAGE_KDF = 1;
  localparam int unsigned STAGE_HMAC = 2;
  localparam int unsigned KDF_BLOCK_LANES = 17;
  localparam int unsigned MASK_WATCH_CYCLES = ZEROIZE_CLEAR_LIMIT + 32;
  localparam int unsigned STAGE_WAIT_LIMIT = 200000;

  // Held commands of top_derive_seed
  localparam int unsigned HOLD_ENROLL = 1;
  localparam int unsigned HOLD_RECONSTRUCT = 2;
  localparam int unsigned HOLD_DERIVE = 3;
  localparam int unsigned HOLD_CYCLES = 3000;

  // Derive leakage runs
  localparam int unsigned LEAK_PARENT = 4;
  localparam int unsigned LEAK_CHILD = 5;
  localparam logic [3:0] LEAK_CHILD_POLICY = 4'h4;
  localparam int unsigned LEAK_MOST_RUNS = 1000;
  localparam int unsigned LEAK_MOST_LANES = 32;
  localparam int unsigned LEAK_REGISTERS = 2;
  localparam real BOUND_SCALE = 1.0e6;

  // KDF ends seen by the KDF watch. Both state shares and both cross terms must be
  // zero from the cycle after the one with the KDF's done.
  int unsigned kdf_ends = 0;
  int unsigned kdf_live_at_done = 0;
  bit kdf_watch = 1'b0;

  task automatic watch_kdf_end();
    kdf_watch = 1'b1;
    forever begin
      @(posedge ctl.clk);
      if (fault.keccak_done === 1'b1 && fault.keccak_mode === KM_KDF) begin
        int unsigned done_cycle = ctl.cycle;
        kdf_ends++;
        if (fault.mask_set[MASK_STATE_BIT] !== 1'b0 || fault.mask_set[MASK_CROSS_BIT] !== 1'b0)
          kdf_live_at_done++;
        @(posedge ctl.clk);
        igp_check::equal($sformatf("cycle after the KDF done of cycle %0d: state shares set",
                                   done_cycle), fault.mask_set[MASK_STATE_BIT], 1'b0);
        igp_check::equal($sformatf("cycle after the KDF done of cycle %0d: cross terms set",
                                   done_cycle), fault.mask_set[MASK_CROSS_BIT], 1'b0);
      end
    end
  endtask

  // The generator steps only at an edge that ends a busy cycle of the Keccak unit or
  // of its own seeding, and holds a live state frozen in every other cycle
  int unsigned frozen_cycles = 0;

  task automatic watch_stream_frozen();
    logic stepping = 1'b0;
    forever begin
      @(posedge ctl.clk);
      if (fault.stream_moved === 1'b1 && !stepping)
        igp_check::equal($sformatf("cycle %0d: keystream stepped with the Keccak unit idle",
                                   ctl.cycle), fault.stream_moved, 1'b0);
      if (fault.stream_live === 1'b1 && !stepping) frozen_cycles++;
      stepping = (fault.keccak_busy !== 1'b0) || (fault.stream_busy !== 1'b0);
    end
  endtask

  // A command that reached its tag ran one KDF
  function automatic void check_kdf_ends(string name, int unsigned earlier, logic [7:0] status);
    if (!kdf_watch || !(status inside {ST_OK, ST_ERR_TAG})) return;
    igp_check::equal({name, ": KDF ends checked"}, kdf_ends - earlier, 1);
    $display("[%0d] %s: shares clear after the KDF end, %0d of %0d KDF ends with shares %s",
             ctl.cycle, name, kdf_live_at_done, kdf_ends, "in the done cycle");
    $display("[%0d] %s: %0d cycles with a live keystream held while the Keccak unit was idle",
             ctl.cycle, name, frozen_cycles);
    igp_check::require({name, ": a live keystream held in an idle cycle"}, frozen_cycles > 0);
  endfunction

  task automatic checked_slot(string name);
    do_reconstruct(name);
    do_derive({name, ".derive"});
    do_sideload({name, ".sideload"});
  endtask

  // 1. Zeroize and one-cycle reset in mid-permutation of a reconstruct's KDF and HMAC

  task test_mask_zero();
    int unsigned points = exp.get_int("points");
    start_device(0);
    load_record("nvm");
    checked_slot("ref");
    for (int unsigned i = 0; i < points; i++) mask_stop($sformatf("mz%0d", i));
  endtask

  // Wait for the middle of the second permutation of a stage
  task automatic wait_mid_permutation(string name, int unsigned stage);
    int unsigned start = ctl.cycle;
    int unsigned lanes = 0;
    int unsigned opened = 0;
    localparam int unsigned HALF = igp_keccak_pkg::PERM_CYCLES / 2;
    forever begin
      @(posedge ctl.clk);
      if (ctl.cycle - start > STAGE_WAIT_LIMIT)
        $fatal(1, "%s: stage %0d never reached", name, stage);
      if (stage == STAGE_KDF) begin
        if (fault.keccak_lane === 1'b1 && fault.keccak_mode === KM_KDF) lanes++;
        if (lanes == 2 * KDF_BLOCK_LANES) break;
      end else if (fault.keccak_mode === KM_HMAC) begin
        break;
      end
    end
    opened = ctl.cycle;
    env.cycles(stage == STAGE_KDF ? HALF : igp_keccak_pkg::PERM_CYCLES + HALF);
    $display("[%0d] %s: %0d cycles into the %s", ctl.cycle, name, ctl.cycle - opened,
             stage == STAGE_KDF ? "KDF after its second block" : "HMAC");
  endtask

  task automatic mask_stop(string name);
    string run = {name, ".run"};
    int unsigned stop = exp.get_int({name, ".stop"});
    int unsigned stage = exp.get_int({name, ".stage"});
    int unsigned stop_cycle;
    int last_set = -1;
    logic [7:0] live;
    env.use_readout(run);
    push_check(run, OP_RECONSTRUCT, 3'd0, 4'd0, 4'd0, 1'b0);
    wait_mid_permutation(run, stage);

    // The stop must find live shares
    live = fault.mask_set;
    igp_check::equal({run, ": state shares live at the stop"}, live[MASK_STATE_BIT], 1'b1);
    igp_check::equal({run, ": vault key shares live at the stop"}, live[MASK_VAULT_BIT], 1'b1);

    if (stop == STOP_ZEROIZE) begin
      zeroize(stop_cycle);
      repeat (MASK_WATCH_CYCLES) begin
        @(posedge ctl.clk);
        if (fault.mask_set !== '0) last_set = int'(ctl.cycle - stop_cycle);
      end
      $display("[%0d] %s: zeroize written with groups %02h set, last set %0d cycles after it",
               ctl.cycle, run, live, last_set);
      igp_check::require($sformatf("%s: shares set %0d cycles after the zeroize write", run,
                                   last_set), last_set < int'(ZEROIZE_CLEAR_LIMIT));
      zeroize_outcome(run, 1);
    end else begin
      ctl.rst_n <= 1'b0;
      @(posedge ctl.clk);
      ctl.rst_n <= 1'b1;
      stop_cycle = ctl.cycle;
      fork
        watch_shares_after_reset(run);
      join_none
      apb.read_check({run, ": STATUS in the first cycle after reset"}, REG_STATUS, 32'h0000_0400);
      $display("[%0d] %s: one-cycle reset with groups %02h set", ctl.cycle, run, live);
      env.wait_wipe();
      env.configure(16, PWR_OFF_RESET);
    end
    checked_slot({name, ".after"});
  endtask

  // Every share is zero from the second cycle after the reset edge, because the units
  // take the internal reset one edge after the port. The peeks of a cycle are taken at
  // its falling edge and read at the next rising edge.
  task automatic watch_shares_after_reset(string name);
    int unsigned set = 0;
    @(posedge ctl.clk);
    repeat (MASK_WATCH_CYCLES) begin
      @(posedge ctl.clk);
      if (fault.mask_set !== '0) set++;
    end
    igp_check::equal({name, ": cycles with shares set after the reset edge"}, set, 0);
  endtask

  // 2. Keystream seed draws: refused and accepted derives, and a withheld acknowledge

  task test_derive_seed();
    int unsigned holds = exp.get_int("holds");
    start_device(0);
    load_record("nvm");
    do_derive("refused");
    seeded("recon", OP_RECONSTRUCT);
    seeded("root", OP_DERIVE);
    do_sideload("root.sideload");
    do_derive("parent");
    seeded("child", OP_DERIVE);
    do_sideload("child.sideload");
    do_derive("bad_parent");
    env.check_vault("derived", exp.get("derived.vault"));
    apb.read_check("derived: SLOT_POLICY", REG_SLOT_POLICY, exp.get("derived.policy"));
    for (int unsigned i = 0; i < holds; i++) hold_run($sformatf("hold%0d", i));
  endtask

  // Run a command and compare the generator state at its seed done with the model's
  // state after the warm-up from the command's six seed words
  task automatic seeded(string name, logic [3:0] opcode);
    int unsigned dones = fault.seed_dones;
    int unsigned chunks = exp.get_int({name, ".streams"});
    int unsigned wrong = 0;
    if (opcode == OP_RECONSTRUCT) do_reconstruct(name);
    else do_derive(name);
    igp_check::equal({name, ": seed dones"}, fault.seed_dones - dones, 1);
    for (int unsigned i = 0; i < chunks; i++) begin
      logic [255:0] expected = exp.get($sformatf("%s.stream%0d", name, i));
      logic [255:0] seen = fault.seed_state[256*i+:256];
      if (256 * i + 256 > $bits(fault.seed_state)) begin
        expected &= (256'h1 << ($bits(fault.seed_state) - 256 * i)) - 1;
        seen &= (256'h1 << ($bits(fault.seed_state) - 256 * i)) - 1;
      end
      if (seen !== expected) wrong++;
    end
    $display("[%0d] %s: keystream state at the seed done %s the model's", ctl.cycle, name,
             wrong == 0 ? "equals" : "differs from");
    igp_check::equal({name, ": keystream state chunks differing from the model's"}, wrong, 0);
  endtask

  task automatic hold_run(string name);
    string run = {name, ".run"};
    int unsigned command = exp.get_int({name, ".command"});
    bit zero = exp.get({name, ".zeroize"}) != 0;
    int unsigned held = exp.get_int({name, ".held"});
    int unsigned at = exp.get_int({run, ".entropy_at"});
    int unsigned delivered;
    int unsigned first = env.nvm.log.size();
    int unsigned powerups = env.puf.powerups;
    int unsigned start;
    int unsigned moved = 0;
    int unsigned write_cycle;
    logic [3:0] opcode;
    logic [31:0] data;
    logic [31:0] result;
    string what;

    // Place the stream, hold the word and push
    opcode = (command == HOLD_ENROLL) ? OP_ENROLL :
        (command == HOLD_RECONSTRUCT) ? OP_RECONSTRUCT : OP_DERIVE;
    what = (command == HOLD_ENROLL) ? "enroll" : (command == HOLD_RECONSTRUCT) ? "reconstruct" :
        "derive";
    if (opcode == OP_DERIVE) begin
      env.ent.seek(at);
      env.write_label(exp.get({run, ".label"}));
    end else begin
      env.use_readout(run);
    end
    delivered = env.ent.delivered;
    env.ent.hold_word = int'(held);
    env.ent.held_cycles = 0;
    if (opcode == OP_DERIVE)
      push_check(run, OP_DERIVE, 3'(exp.get_int({run, ".slot"})), 4'(exp.get_int({run, ".parent"})),
                 4'(exp.get_int({run, ".policy"})), 1'b0);
    else push_check(run, opcode, 3'd0, 4'd0, 4'd0, 1'b0);

    // Wait for the request on the held word, then hold it
    start = ctl.cycle;
    while (env.ent.held_cycles == 0) begin
      @(posedge ctl.clk);
      if (ctl.cycle - start > STAGE_WAIT_LIMIT)
        $fatal(1, "%s: held word %0d never asked", run, held);
    end
    igp_check::equal({run, ": words before the held one"}, env.ent.delivered - delivered,
                     held - at);
    repeat (HOLD_CYCLES) begin
      @(posedge ctl.clk);
      if (ctl.irq === 1'b1 || env.nvm.vif.htrans !== HTRANS_IDLE || fault.keccak_lane === 1'b1 ||
          fault.mask_set[MASK_STATE_BIT] !== 1'b0 || env.ent.vif.req !== 1'b1)
        moved++;
    end
    apb.read(REG_STATUS, data);
    $display("[%0d] %s: %s held on entropy word %0d for %0d cycles", ctl.cycle, run, what,
             held - at, env.ent.held_cycles);
    igp_check::equal({run, ": cycles with a result, NVM, Keccak or dropped request in the hold"},
                     moved, 0);
    igp_check::equal({run, ": results in the hold"}, igp_regs::res_count(data), 0);
    igp_check::equal({run, ": NVM beats in the hold"}, env.nvm.log.size(), first);
    igp_check::equal({run, ": power-ups in the hold"}, env.puf.powerups, powerups);

    // A zeroize ends the command, a release lets it finish with the model's result
    if (zero) begin
      zeroize(write_cycle);
      zeroize_outcome(run, 1);
      env.ent.hold_word = -1;
      checked_slot({name, ".after"});
      return;
    end
    env.ent.hold_word = -1;
    env.wait_result(result);
    igp_check::equal({run, ": result opcode"}, result[11:8], opcode);
    igp_check::equal({run, ": result status"}, result[7:0], exp.get({run, ".status"}));
    igp_check::equal({run, ": entropy words"}, env.ent.delivered - delivered,
                     exp.has({run, ".entropy_used"}) ? exp.get({run, ".entropy_used"}) :
                     DRAW_WORDS);
    if (opcode == OP_ENROLL) begin
      env.check_record(run, $sformatf("record%0d.hex", exp.get_int({run, ".record"})));
      load_record("nvm");
    end else if (opcode == OP_RECONSTRUCT) begin
      env.check_vault(run, exp.get({run, ".vault"}));
    end else begin
      do_sideload({name, ".sideload"});
    end
  endtask

  // 3. Fixed against random parent key in the vault's derive lanes

  int unsigned leak_toggles[LEAK_MOST_RUNS][LEAK_REGISTERS][LEAK_MOST_LANES];
  int unsigned leak_lanes[LEAK_MOST_RUNS];
  bit leak_on = 1'b0;
  int unsigned leak_run = 0;

  // Toggles of each vault lane register up to each lane the Keccak unit takes in a derive
  task automatic watch_vault_lanes();
    logic [63:0] previous[LEAK_REGISTERS];
    int unsigned pending[LEAK_REGISTERS];
    forever begin
      @(posedge ctl.clk);
      if (!leak_on) begin
        previous[0] = fault.vault_lane_a;
        previous[1] = fault.vault_lane_b;
        pending = '{default: 0};
        continue;
      end
      pending[0] += $countones(fault.vault_lane_a ^ previous[0]);
      pending[1] += $countones(fault.vault_lane_b ^ previous[1]);
      previous[0] = fault.vault_lane_a;
      previous[1] = fault.vault_lane_b;
      if (fault.keccak_lane === 1'b1 && fault.keccak_mode === KM_DERIVE) begin
        int unsigned lane = leak_lanes[leak_run];
        if (lane < LEAK_MOST_LANES) begin
          leak_toggles[leak_run][0][lane] = pending[0];
          leak_toggles[leak_run][1][lane] = pending[1];
        end
        leak_lanes[leak_run]++;
        pending = '{default: 0};
      end
    end
  endtask

  task test_derive_leak();
    int unsigned runs = exp.get_int("runs");
    logic [255:0] child_label = exp.get("child.label");
    int unsigned lanes;
    int unsigned groups[$];
    if (runs > LEAK_MOST_RUNS) $fatal(1, "%0d runs, at most %0d", runs, LEAK_MOST_RUNS);
    start_device(0);
    load_record("nvm");
    do_reconstruct("recon");
    fork
      watch_vault_lanes();
    join_none
    for (int unsigned i = 0; i < runs; i++) begin
      string name = $sformatf("leak%0d", i);
      env.derive({name, ".parent"}, 3'(LEAK_PARENT), PARENT_ROOT, 4'd0, exp.get({name, ".label"}),
                 ST_OK);
      leak_run = i;
      leak_lanes[i] = 0;
      leak_on = 1'b1;
      env.derive({name, ".child"}, 3'(LEAK_CHILD), 4'(LEAK_PARENT), LEAK_CHILD_POLICY,
                 child_label, ST_OK);
      leak_on = 1'b0;
      env.engine[0].fetch_check({name, ".child"}, 3'(LEAK_CHILD), 1'b0, exp.get({name, ".key"}));
      groups.push_back(exp.get_int({name, ".group"}));
      if (i == 0) lanes = leak_lanes[0];
      igp_check::equal({name, ": derive lanes"}, leak_lanes[i], lanes);
      if (i % 50 == 49) $display("[%0d] derive_leak: %0d of %0d runs", ctl.cycle, i + 1, runs);
    end
    if (lanes > LEAK_MOST_LANES) $fatal(1, "%0d derive lanes, at most %0d", lanes, LEAK_MOST_LANES);
    leak_verdict(runs, lanes, groups);
  endtask

  function automatic real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // Welch's t on the centred square of each position's toggle count, fixed group 0
  function automatic void leak_verdict(int unsigned runs, int unsigned lanes,
                                       ref int unsigned groups[$]);
    int unsigned tests = LEAK_REGISTERS * lanes;
    real bound = real'(exp.get_int($sformatf("bound%0d", tests))) / BOUND_SCALE;
    int unsigned over = 0;
    string register_name[LEAK_REGISTERS] = '{"lane A", "lane B"};
    $display("derive_leak: %0d runs, %0d derive lanes, |t| bound %f over %0d tests", runs, lanes,
             bound, tests);
    for (int unsigned r = 0; r < LEAK_REGISTERS; r++) begin
      real largest = 0.0;
      int unsigned at = 0;
      int unsigned still = 0;
      string means = "";

      // A register that never toggles would pass every test
      for (int unsigned i = 0; i < runs; i++) begin
        int unsigned total = 0;
        for (int unsigned k = 0; k < lanes; k++) total += leak_toggles[i][r][k];
        if (total == 0) still++;
      end
      igp_check::equal({"derive_leak: runs without a toggle of ", register_name[r]}, still, 0);
      for (int unsigned k = 0; k < lanes; k++) begin
        real mean_toggles = 0.0;
        for (int unsigned i = 0; i < runs; i++) mean_toggles += real'(leak_toggles[i][r][k]);
        means = {means, $sformatf(" %.1f", mean_toggles / real'(runs))};
      end
      $display("derive_leak: %s: mean toggles by lane%s", register_name[r], means);
      for (int unsigned k = 0; k < lanes; k++) begin
        real pooled = 0.0;
        real sum[2] = '{0.0, 0.0};
        real square[2] = '{0.0, 0.0};
        int unsigned count[2] = '{0, 0};
        real mean[2];
        real variance[2];
        real spread;
        real t;
        for (int unsigned i = 0; i < runs; i++) pooled += real'(leak_toggles[i][r][k]);
        pooled /= real'(runs);
        for (int unsigned i = 0; i < runs; i++) begin
          int unsigned g = (groups[i] == 0) ? 0 : 1;
          real y = (real'(leak_toggles[i][r][k]) - pooled) ** 2;
          sum[g] += y;
          square[g] += y * y;
          count[g]++;
        end
        for (int unsigned g = 0; g < 2; g++) begin
          mean[g] = sum[g] / real'(count[g]);
          variance[g] = (square[g] - real'(count[g]) * mean[g] * mean[g]) / real'(count[g] - 1);
          if (variance[g] < 0.0) variance[g] = 0.0;
        end
        spread = variance[0] / real'(count[0]) + variance[1] / real'(count[1]);
        if (spread == 0.0) t = (mean[0] == mean[1]) ? 0.0 : 1.0e9;
        else t = (mean[0] - mean[1]) / $sqrt(spread);
        if (magnitude(t) > magnitude(largest)) begin
          largest = t;
          at = k;
        end
        if (magnitude(t) >= bound) over++;
      end
      $display("derive_leak: %s: largest |t| %f at lane %0d", register_name[r], magnitude(largest),
               at);
    end
    igp_check::equal("derive_leak: positions at or over the bound", over, 0);
  endfunction

  // 4. Fresh parent key shares in every derive from one stored parent

  logic [63:0] refresh_a[$];
  logic [63:0] refresh_b[$];
  bit refresh_on = 1'b0;

  // Note the vault's lane words at every lane the Keccak unit takes in a derive
  task automatic watch_refresh_lanes();
    forever begin
      @(posedge ctl.clk);
      if (refresh_on && fault.keccak_lane === 1'b1 && fault.keccak_mode === KM_DERIVE) begin
        refresh_a.push_back(fault.vault_lane_a);
        refresh_b.push_back(fault.vault_lane_b);
      end
    end
  endtask

  task test_derive_refresh();
    int unsigned derives = exp.get_int("derives");
    logic [63:0] slot_a[$];
    logic [63:0] slot_b[$];
    logic [63:0] root_a[$];
    logic [63:0] root_b[$];
    start_device(0);
    load_record("nvm");
    do_reconstruct("recon");
    fork
      watch_refresh_lanes();
    join_none

    // Store the parent, a derive from the root that counts with the root's own
    refresh_derive("parent", exp.get("root.key"), root_a, root_b);

    // Derive again and again from the stored slot, then from the root
    for (int unsigned i = 0; i < derives; i++) begin
      refresh_derive($sformatf("slot%0d", i), exp.get("slot.key"), slot_a, slot_b);
      do_sideload($sformatf("slot%0d.sideload", i));
    end
    for (int unsigned i = 0; i < derives; i++) begin
      refresh_derive($sformatf("root%0d", i), exp.get("root.key"), root_a, root_b);
      do_sideload($sformatf("root%0d.sideload", i));
    end
    env.check_vault("end", exp.get("end.vault"));
    apb.read_check("end: SLOT_POLICY", REG_SLOT_POLICY, exp.get("end.policy"));
    check_refresh("slot parent", derives, slot_a, slot_b);
    check_refresh("root parent", derives + 1, root_a, root_b);
  endtask

  // Run one derive and keep the parent key words that its vault lanes presented
  task automatic refresh_derive(string name, logic [255:0] key, ref logic [63:0] group_a[$],
                                ref logic [63:0] group_b[$]);
    int unsigned key_lanes = exp.get_int("key_lanes");
    int unsigned wrong = 0;
    refresh_a.delete();
    refresh_b.delete();
    refresh_on = 1'b1;
    do_derive(name);
    refresh_on = 1'b0;
    igp_check::equal({name, ": derive lanes"}, refresh_a.size(), exp.get_int("derive_lanes"));
    if (refresh_a.size() < key_lanes) $fatal(1, "%s: %0d derive lanes seen", name, refresh_a.size());
    for (int unsigned k = 0; k < key_lanes; k++) begin
      if ((refresh_a[k] ^ refresh_b[k]) !== key[64*k+:64]) wrong++;
      group_a.push_back(refresh_a[k]);
      group_b.push_back(refresh_b[k]);
    end
    igp_check::equal({name, ": key lanes whose shares do not give the model's parent key"}, wrong,
                     0);
  endtask

  // No share word may come back at its lane position in another derive of one parent
  function automatic void check_refresh(string group, int unsigned derives,
                                        ref logic [63:0] group_a[$], ref logic [63:0] group_b[$]);
    int unsigned key_lanes = exp.get_int("key_lanes");
    int unsigned repeats_a = 0;
    int unsigned repeats_b = 0;
    igp_check::equal({group, ": key lanes kept"}, group_a.size(), derives * key_lanes);
    if (group_a.size() != derives * key_lanes) return;
    for (int unsigned k = 0; k < key_lanes; k++) begin
      for (int unsigned i = 1; i < derives; i++) begin
        for (int unsigned j = 0; j < i; j++) begin
          if (group_a[key_lanes * i + k] === group_a[key_lanes * j + k]) begin
            if (repeats_a < 4)
              $display("%s: key lane %0d share A of derive %0d repeats derive %0d: %016h", group,
                       k, i, j, group_a[key_lanes * i + k]);
            repeats_a++;
          end
          if (group_b[key_lanes * i + k] === group_b[key_lanes * j + k]) begin
            if (repeats_b < 4)
              $display("%s: key lane %0d share B of derive %0d repeats derive %0d: %016h", group,
                       k, i, j, group_b[key_lanes * i + k]);
            repeats_b++;
          end
        end
      end
    end
    $display("derive_refresh: %s: %0d derives, %0d key lanes each, %0d share A and %0d share B words repeated",
             group, derives, key_lanes, repeats_a, repeats_b);
    igp_check::equal({group, ": share A words repeated at their lane"}, repeats_a, 0);
    igp_check::equal({group, ": share B words repeated at their lane"}, repeats_b, 0);
  endfunction
