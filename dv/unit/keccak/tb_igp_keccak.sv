// Keccak unit testbench

module tb_igp_keccak;
  import igp_pkg::*;

  // Permutation length the unit is specified with: 24 rounds of six cycles
  localparam int unsigned ROUNDS = 24;
  localparam int unsigned ROUND_CYCLES = 6;
  localparam int unsigned PERM_CYCLES = ROUNDS * ROUND_CYCLES;
  localparam int unsigned RATE_LANES = 17;
  localparam int unsigned ROOT_LANES = KEY_W / LANE_W;
  localparam int unsigned OUT_LANES = XOF_LANES;

  // Root stream started with the unit: lanes taken in cycles 2 to 5, done in cycle 6
  localparam int unsigned ROOT_FIRST_CYCLE = 2;
  localparam int unsigned ROOT_DONE_CYCLE = ROOT_FIRST_CYCLE + ROOT_LANES;

  localparam int unsigned MAX_OPS = 256;
  localparam int unsigned MAX_LANES = 8192;
  localparam int unsigned OP_TIMEOUT = 20000;
  localparam int unsigned SEED_TIMEOUT = 1000;
  localparam int unsigned WATCHDOG_CYCLES = 1000000;

  localparam logic [7:0] OP_RUN = 8'h00;
  localparam logic [7:0] OP_CLEAR = 8'h01;
  localparam logic [7:0] OP_RESET = 8'h02;
  localparam logic [7:0] OP_END = 8'hff;

  typedef struct packed {
    logic [7:0]                  kind;
    logic [7:0]                  mode;
    logic [15:0]                 lanes;
    logic [15:0]                 offset;
    logic [7:0]                  gap;
    logic [15:0]                 abort_at;
    logic [15:0]                 writes;
    logic [7:0]                  perms;
    logic [7:0]                  squeezes;
    logic [7:0]                  reseed;
    logic [KEY_W-1:0]            key;
    logic [KEY_W-1:0]            key_reg;
    logic [KEY_W-1:0]            message;
    logic [TAG_W-1:0]            tag;
    logic [7:0]                  split;
    logic [7:0]                  split_gap;
    logic [7:0]                  root;
    logic [7:0]                  clear_after;
    logic [OUT_LANES*LANE_W-1:0] out;
  } op_t;

  op_t ops[MAX_OPS];
  logic [2*LANE_W-1:0] lane_mem[MAX_LANES];

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic start = 1'b0;
  keccak_mode_e mode = KM_DIGEST;
  logic busy;
  logic done;
  logic lane_valid;
  logic [LANE_W-1:0] lane_a;
  logic [LANE_W-1:0] lane_b;
  logic lane_last;
  logic lane_ready;
  logic key_valid;
  logic [KEY_W-1:0] key_a;
  logic [KEY_W-1:0] key_b;
  logic [TAG_W-1:0] tag;
  logic out_valid;
  logic [LANE_W-1:0] out_a;
  logic [LANE_W-1:0] out_b;
  logic fsm_err;

  // Testbench lane source, and the select of the vault as source
  logic source_valid = 1'b0;
  logic [LANE_W-1:0] source_a = '0;
  logic [LANE_W-1:0] source_b = '0;
  logic source_last = 1'b0;
  logic from_vault = 1'b0;

  // Vault as the first source of a message: root key bus, root stream and its lanes
  logic zeroize = 1'b0;
  logic root_key_valid = 1'b0;
  logic [KEY_W-1:0] root_key_a = '0;
  logic [KEY_W-1:0] root_key_b = '0;
  logic root_promote = 1'b0;
  logic root_stream = 1'b0;
  logic root_stream_done;
  logic vault_lane_valid;
  logic [LANE_W-1:0] vault_lane_a;
  logic [LANE_W-1:0] vault_lane_b;
  logic vault_lane_last;
  logic root_valid;
  logic vault_busy;
  logic vault_fsm_busy;
  logic vault_fsm_err;
  logic vault_fsm_mismatch;
  status_e derive_check;
  logic derive_done;
  logic [NUM_PORTS-1:0] sl_ack;
  logic [NUM_PORTS-1:0] sl_err;
  logic [NUM_PORTS-1:0][KEY_W-1:0] sl_key;
  logic [NUM_SLOTS-1:0] slot_valid;
  logic [NUM_SLOTS-1:0] slot_locked;
  logic [NUM_SLOTS-1:0][POLICY_W-1:0] slot_policy;
  logic recov_sideload;

  // Generator beside the unit, as in the top
  logic generator_clear = 1'b0;
  logic seed = 1'b0;
  logic seed_done;
  logic seeded;
  logic ent_req;
  logic ent_ack = 1'b0;
  logic [31:0] ent_data = '0;
  logic [CHI_RAND_W-1:0] chi_rand;
  logic [REFRESH_W-1:0] refresh;
  logic generator_busy;
  logic generator_fsm_err;
  logic generator_check_err;

  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned cycle_count = 0;
  int unsigned reseeds = 0;
  int done_offset = -1;
  int unsigned out_checks = 0;
  int unsigned quiet_checks = 0;
  int unsigned step_checks = 0;

  always #5 clk = ~clk;

  igp_keccak u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_clear     (clear),
      .i_start     (start),
      .i_mode      (mode),
      .o_busy      (busy),
      .o_done      (done),
      .i_lane_valid(lane_valid),
      .i_lane_a    (lane_a),
      .i_lane_b    (lane_b),
      .i_lane_last (lane_last),
      .o_lane_ready(lane_ready),
      .i_rand      (chi_rand),
      .o_key_valid (key_valid),
      .o_key_a     (key_a),
      .o_key_b     (key_b),
      .o_tag       (tag),
      .o_out_valid (out_valid),
      .o_out_a     (out_a),
      .o_out_b     (out_b),
      .o_fsm_err   (fsm_err)
  );

  // Lane port: the vault's root stream or the testbench
  assign lane_valid = from_vault ? vault_lane_valid : source_valid;
  assign lane_a = from_vault ? vault_lane_a : source_a;
  assign lane_b = from_vault ? vault_lane_b : source_b;
  assign lane_last = from_vault ? vault_lane_last : source_last;

  igp_vault u_vault (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_zeroize         (zeroize),
      .i_key_valid       (root_key_valid),
      .i_key_a           (root_key_a),
      .i_key_b           (root_key_b),
      .i_key_dest        (KD_ROOT),
      .i_root_clear      (1'b0),
      .i_root_promote    (root_promote),
      .i_derive_start    (1'b0),
      .i_derive_slot     ('0),
      .i_derive_parent   (PARENT_ROOT),
      .i_derive_policy   ('0),
      .i_derive_label    ('0),
      .o_derive_check    (derive_check),
      .o_derive_done     (derive_done),
      .i_root_stream     (root_stream),
      .o_root_stream_done(root_stream_done),
      .o_lane_valid      (vault_lane_valid),
      .o_lane_a          (vault_lane_a),
      .o_lane_b          (vault_lane_b),
      .o_lane_last       (vault_lane_last),
      .i_lane_ready      (lane_ready && from_vault),
      .i_refresh         (refresh),
      .i_refresh_valid   (busy),
      .i_sl_req          ('0),
      .i_sl_slot         ('0),
      .o_sl_ack          (sl_ack),
      .o_sl_err          (sl_err),
      .o_sl_key          (sl_key),
      .o_root_valid      (root_valid),
      .o_slot_valid      (slot_valid),
      .o_slot_locked     (slot_locked),
      .o_slot_policy     (slot_policy),
      .o_recov_sideload  (recov_sideload),
      .o_busy            (vault_busy),
      .o_fsm_busy        (vault_fsm_busy),
      .o_fsm_err         (vault_fsm_err),
      .o_fsm_mismatch    (vault_fsm_mismatch)
  );

  igp_keystream u_keystream (
      .i_clk      (clk),
      .i_flag_clk (clk),
      .i_rst_n    (rst_n),
      .i_clear    (clear || generator_clear),
      .i_seed     (seed),
      .o_seed_done(seed_done),
      .o_seeded   (seeded),
      .o_ent_req  (ent_req),
      .i_ent_ack  (ent_ack),
      .i_ent_data (ent_data),
      .i_step     (busy),
      .o_chi_rand (chi_rand),
      .o_refresh  (refresh),
      .o_busy     (generator_busy),
      .o_check_err(generator_check_err),
      .o_fsm_err  (generator_fsm_err)
  );

  // Stop a hung run
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // Entropy source: random words, acknowledged in three cycles of four
  always @(negedge clk) begin
    #1;
    ent_ack  = ent_req && ($urandom_range(3) != 0);
    ent_data = $urandom();
  end

  // Check every cycle: quiet key bus and output port, one-hot control, vault lanes only
  // while the vault is the source
  always @(negedge clk) begin
    if (rst_n) begin
      if (!key_valid && ((key_a != '0) || (key_b != '0))) begin
        errors++;
        $error("key shares not zero outside the key pulse: %h %h", key_a, key_b);
      end
      if (!out_valid) begin
        quiet_checks++;
        if ((out_a != '0) || (out_b != '0)) begin
          errors++;
          $error("output shares not zero outside a valid cycle: %h %h", out_a, out_b);
        end
      end
      if (fsm_err || generator_fsm_err || vault_fsm_err || vault_fsm_mismatch) begin
        errors++;
        $error("control state not one-hot or copies differ (unit %b, generator %b, vault %b %b)",
               fsm_err, generator_fsm_err, vault_fsm_err, vault_fsm_mismatch);
      end
      // No sideload port is driven, so the vault's busy flag is its control state's
      if (vault_fsm_busy !== vault_busy) begin
        errors++;
        $error("vault control busy %b differs from its busy %b with no sideload request",
               vault_fsm_busy, vault_busy);
      end
      if (vault_lane_valid && !from_vault) begin
        errors++;
        $error("vault lane valid while the testbench is the source");
      end
      if (generator_check_err) begin
        errors++;
        $error("keystream check set by a working generator");
      end
    end
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // Both state shares and both cross-term registers hold nothing
  task automatic check_state_zero(input string what);
    check(u_dut.state_a_r == '0, $sformatf("%s: state_a_r not zero", what));
    check(u_dut.state_b_r == '0, $sformatf("%s: state_b_r not zero", what));
    check(u_dut.cross_a_r == '0, $sformatf("%s: cross_a_r not zero", what));
    check(u_dut.cross_b_r == '0, $sformatf("%s: cross_b_r not zero", what));
  endtask

  task automatic check_empty(input string what);
    check_state_zero(what);
    check((u_dut.key_a_r == '0) && (u_dut.key_b_r == '0), $sformatf("%s: key shares not zero", what
          ));
    check((u_dut.message_a_r == '0) && (u_dut.message_b_r == '0), $sformatf(
          "%s: message shares not zero", what));
    check((u_dut.tag_r == '0) && (tag == '0), $sformatf("%s: tag not zero", what));
    check((u_keystream.state_r == '0) && !seeded, $sformatf("%s: generator not cleared", what));
    check(!out_valid && (u_dut.out_select_r == '0), $sformatf("%s: output lane selected", what));
  endtask

  // Vault idle after a root stream or its abort, with its lane register empty
  task automatic check_vault_idle(input string what);
    check(!vault_busy && !vault_lane_valid, $sformatf("%s: vault busy", what));
    check((u_vault.lane_a_r == '0) && (u_vault.lane_b_r == '0), $sformatf(
          "%s: vault lane register not zero", what));
  endtask

  // Load the root key of an operation into the vault and make it valid
  task automatic load_root(input op_t op);
    logic [2*LANE_W-1:0] shares;
    for (int lane = 0; lane < ROOT_LANES; lane++) begin
      shares = lane_mem[op.offset+lane];
      root_key_a[LANE_W*lane+:LANE_W] = shares[2*LANE_W-1:LANE_W];
      root_key_b[LANE_W*lane+:LANE_W] = shares[LANE_W-1:0];
    end
    root_key_valid = 1'b1;
    @(negedge clk);
    root_key_valid = 1'b0;
    root_promote   = 1'b1;
    @(negedge clk);
    root_promote = 1'b0;
    check(root_valid, "root key not valid after its load");
    check((u_vault.root_key_a_r == root_key_a) && (u_vault.root_key_b_r == root_key_b),
          "vault root shares differ from the loaded ones");
  endtask

  // Draw a new generator seed from the entropy source
  task automatic reseed(input string what);
    int unsigned waited;
    seed = 1'b1;
    @(negedge clk);
    seed   = 1'b0;
    waited = 0;
    while (!seed_done && (waited < SEED_TIMEOUT)) begin
      check(!busy, $sformatf("%s: unit busy during the seed draw", what));
      @(negedge clk);
      waited++;
    end
    check(seed_done, $sformatf("%s: no seed done after %0d cycles", what, SEED_TIMEOUT));
    @(negedge clk);
    check(seeded, $sformatf("%s: generator not seeded", what));
    reseeds++;
  endtask

  task automatic run_op(input int unsigned number, input op_t op);
    int unsigned cycles;
    int unsigned work;
    int unsigned expected_work;
    int unsigned sent;
    int unsigned done_count;
    int unsigned key_count;
    int unsigned gap_count;
    int unsigned gaps;
    int unsigned last_lane_cycle;
    int unsigned expected_after;
    int unsigned out_lanes;
    int unsigned out_count;
    int unsigned first_out_cycle;
    int unsigned hold;
    int unsigned root_done_cycle;
    int offset;
    bit presented;
    bit in_gap;
    bit aborted;
    bit split_done;
    bit valid_now;
    bit busy_before;
    logic [REFRESH_W-1:0] refresh_before;
    logic [KEY_W-1:0] key_seen;
    logic [2*LANE_W-1:0] shares;
    logic [LANE_W-1:0] expected_lane;
    logic [KEY_W-1:0] root_before_a;
    logic [KEY_W-1:0] root_before_b;
    string name;

    cycles = 0;
    work = 0;
    sent = 0;
    done_count = 0;
    key_count = 0;
    gap_count = 0;
    gaps = 0;
    presented = 1'b0;
    in_gap = 1'b0;
    aborted = 1'b0;
    key_seen = '0;
    out_count = 0;
    first_out_cycle = 0;
    hold = 0;
    root_done_cycle = 0;
    split_done = 1'b0;
    busy_before = 1'b0;
    refresh_before = '0;
    expected_work = op.writes + PERM_CYCLES * op.perms + op.squeezes;
    out_lanes = (op.mode == KM_HASH) ? HASH_LANES : (op.mode == KM_XOF) ? XOF_LANES : 0;
    name = $sformatf("op %0d", number);

    // Root key into the vault, then a fresh generator seed when asked for, or when the
    // last clear took it
    if (op.root != 0) begin
      load_root(op);
    end
    root_before_a = u_vault.root_key_a_r;
    root_before_b = u_vault.root_key_b_r;
    if ((op.reseed != 0) || !seeded) begin
      reseed(name);
    end

    // Start pulse, with the root stream in the same cycle
    start = 1'b1;
    mode = keccak_mode_e'(op.mode[2:0]);
    root_stream = (op.root != 0);
    @(negedge clk);
    start = 1'b0;
    root_stream = 1'b0;
    from_vault = (op.root != 0);

    forever begin
      cycles++;
      if (cycles > OP_TIMEOUT) begin
        $fatal(1, "%s: no done after %0d cycles", name, OP_TIMEOUT);
      end

      // Abort the operation, a root stream with a zeroize of the vault
      if ((op.kind != OP_RUN) && (cycles == op.abort_at)) begin
        source_valid = 1'b0;
        if (op.kind == OP_CLEAR) begin
          clear   = 1'b1;
          zeroize = (op.root != 0);
          @(negedge clk);
          clear = 1'b0;
          zeroize = 1'b0;
          from_vault = 1'b0;
        end else begin
          rst_n = 1'b0;
          from_vault = 1'b0;
          repeat (2) @(negedge clk);
          rst_n = 1'b1;
        end
        aborted = 1'b1;
        $display("%s: aborted with %0d lanes taken and %0d output lanes seen", name, sent,
                 out_count);
        break;
      end

      // Hand the lane port to the testbench after the root stream's done
      if (from_vault && root_stream_done) begin
        root_done_cycle = cycles;
        check(cycles == ROOT_DONE_CYCLE, $sformatf(
              "%s: root stream done in cycle %0d, expected %0d", name, cycles, ROOT_DONE_CYCLE));
        check(sent == ROOT_LANES, $sformatf("%s: root stream done after %0d lanes", name, sent));
        from_vault = 1'b0;
        hold = op.split_gap;
      end

      // Offer the next lane, as two shares
      if (!from_vault && (hold == 0) && !presented && (sent < op.lanes) && ((op.gap == 0) || (
          $urandom_range(
              99
          ) >= op.gap))) begin
        presented = 1'b1;
        shares = lane_mem[op.offset+sent];
        source_a = shares[2*LANE_W-1:LANE_W];
        source_b = shares[LANE_W-1:0];
        source_last = (sent + 1 == op.lanes);
      end else if (hold != 0) begin
        hold--;
      end
      source_valid = presented;
      valid_now = from_vault ? vault_lane_valid : source_valid;

      // The unit stays busy until done, and the generator steps in every busy cycle,
      // also while no source offers a lane
      check(busy, $sformatf("%s: unit idle in cycle %0d before done", name, cycles));
      if (busy_before) begin
        step_checks++;
        check(refresh != refresh_before, $sformatf(
              "%s: generator did not step in cycle %0d", name, cycles));
      end
      busy_before = busy;
      refresh_before = refresh;

      // Count the cycles the unit works, not those it waits for a lane
      if (busy && !(lane_ready && !valid_now)) begin
        work++;
      end

      // Time the permutation between two blocks
      if (in_gap) begin
        if (lane_ready) begin
          check(gap_count == PERM_CYCLES, $sformatf(
                "%s: ready returned %0d cycles after a block, expected %0d",
                name,
                gap_count,
                PERM_CYCLES
                ));
          in_gap = 1'b0;
          gaps++;
        end else begin
          gap_count++;
        end
      end

      // Lane transfer. A root lane must carry the stored key lane refreshed in both
      // shares, with no last flag, one per cycle from the stream's start.
      if (valid_now && lane_ready) begin
        if (from_vault) begin
          shares = lane_mem[op.offset+sent];
          expected_lane = shares[2*LANE_W-1:LANE_W] ^ shares[LANE_W-1:0];
          check((vault_lane_a ^ vault_lane_b) == expected_lane, $sformatf(
                "%s: root lane %0d is %h, expected %h",
                name,
                sent,
                vault_lane_a ^ vault_lane_b,
                expected_lane
                ));
          check((vault_lane_a != shares[2*LANE_W-1:LANE_W]) && (vault_lane_b != shares[LANE_W-1:0]),
                $sformatf("%s: root lane %0d not refreshed", name, sent));
          check(!vault_lane_last, $sformatf("%s: root lane %0d carries the last flag", name, sent));
          check(cycles == ROOT_FIRST_CYCLE + sent, $sformatf(
                "%s: root lane %0d taken in cycle %0d, expected %0d",
                name,
                sent,
                cycles,
                ROOT_FIRST_CYCLE + sent
                ));
        end
        sent++;
        last_lane_cycle = cycles;
        presented = 1'b0;
        if ((sent % RATE_LANES == 0) && (sent < op.lanes)) begin
          in_gap = 1'b1;
          gap_count = 0;
        end

        // Pause the testbench source between the two parts of a split message
        if ((op.root == 0) && (op.split != 0) && !split_done && (sent == op.split)) begin
          split_done = 1'b1;
          hold = op.split_gap;
        end
      end

      // Output lanes, each the XOR of its shares, share B random
      if (out_valid) begin
        if (out_count == 0) begin
          first_out_cycle = cycles;
        end
        if (out_count < out_lanes) begin
          expected_lane = op.out[LANE_W*out_count+:LANE_W];
          out_checks++;
          check((out_a ^ out_b) == expected_lane, $sformatf(
                "%s: output lane %0d is %h, expected %h",
                name,
                out_count,
                out_a ^ out_b,
                expected_lane
                ));
          check(out_b != '0, $sformatf("%s: output lane %0d share B zero", name, out_count));
        end
        out_count++;
      end

      if (key_valid) begin
        key_count++;
        key_seen = key_a ^ key_b;
        check(key_b != '0, $sformatf("%s: key share B zero in the key pulse", name));
      end
      if (done) begin
        done_count++;
        break;
      end
      @(negedge clk);
      source_valid = 1'b0;
    end

    source_valid = 1'b0;
    source_last  = 1'b0;
    @(negedge clk);

    if (aborted) begin
      check(done_count == 0, $sformatf("%s: done before the abort", name));
      check(!busy, $sformatf("%s: busy after the abort", name));
      check_empty($sformatf("%s: after the %s", name, (op.kind == OP_CLEAR) ? "clear" : "reset"));
      if (op.root != 0) begin
        check_vault_idle($sformatf("%s: after the abort", name));
        check(!root_valid, $sformatf("%s: root still valid after the vault's clear", name));
      end
      $display("%s: mode %0d aborted by %s after %0d cycles", name, op.mode,
               (op.kind == OP_CLEAR) ? "clear" : "reset", cycles);
      return;
    end

    check(!done && !busy, $sformatf("%s: still busy or done after done", name));
    check(sent == op.lanes, $sformatf("%s: %0d of %0d lanes taken", name, sent, op.lanes));
    check(work == expected_work, $sformatf(
          "%s: %0d working cycles, expected %0d", name, work, expected_work));
    if ((op.mode == KM_KDF) || (op.mode == KM_DERIVE)) begin
      check(key_count == 1, $sformatf("%s: %0d key pulses", name, key_count));
      check(key_seen == op.key, $sformatf("%s: key %h, expected %h", name, key_seen, op.key));
    end else begin
      check(key_count == 0, $sformatf("%s: unexpected key pulse", name));
    end
    check(tag == op.tag, $sformatf("%s: tag %h, expected %h", name, tag, op.tag));

    // Output lanes back to back, ending in the cycle before done
    check(out_count == out_lanes, $sformatf(
          "%s: %0d output lanes, expected %0d", name, out_count, out_lanes));
    if (out_lanes > 0) begin
      $display("%s: output lanes from %0d cycles after the last lane, done after %0d", name,
               first_out_cycle - last_lane_cycle, cycles - last_lane_cycle);
      check(first_out_cycle + out_lanes == cycles, $sformatf(
            "%s: output lanes from cycle %0d, done in cycle %0d", name, first_out_cycle, cycles));
    end

    // A root stream ends with its done, keeps the root and leaves no lane behind
    if (op.root != 0) begin
      check(root_done_cycle == ROOT_DONE_CYCLE, $sformatf("%s: no root stream done", name));
      check_vault_idle(name);
      check(
          root_valid && (u_vault.root_key_a_r == root_before_a) &&
            (u_vault.root_key_b_r == root_before_b),
          $sformatf("%s: root key changed by the root stream", name));
    end

    // Registers the unit keeps, as the XOR of their shares
    check((u_dut.key_a_r ^ u_dut.key_b_r) == op.key_reg, $sformatf(
          "%s: key register %h, expected %h", name, u_dut.key_a_r ^ u_dut.key_b_r, op.key_reg));
    check((u_dut.message_a_r ^ u_dut.message_b_r) == op.message, $sformatf(
          "%s: message register %h, expected %h",
          name,
          u_dut.message_a_r ^ u_dut.message_b_r,
          op.message
          ));
    check_state_zero($sformatf("%s: after done", name));

    // From the last lane to done: the unit's own lane writes, whole permutations and
    // squeezes, and a handshake offset that must be the same for every operation
    if (op.lanes > 0) begin
      expected_after = (op.writes - op.lanes) + PERM_CYCLES * (op.perms - (op.lanes - 1) / RATE_LANES) +
          op.squeezes;
      offset = int'(cycles - last_lane_cycle) - int'(expected_after);
      if (done_offset < 0) begin
        done_offset = offset;
        $display("%s: done %0d cycles after the last lane, %0d after its last squeeze", name,
                 cycles - last_lane_cycle, offset);
      end
      check((offset == done_offset) && (offset >= 0) && (offset <= 2), $sformatf(
            "%s: done %0d cycles after the last lane, expected %0d + %0d",
            name,
            cycles - last_lane_cycle,
            expected_after,
            done_offset
            ));
    end
    $display("%s: mode %0d, %0d lanes, %0d block gaps, %0d working cycles, %0d waiting: ok", name,
             op.mode, op.lanes, gaps, work, cycles - work);

    // The top clears the generator at the end of a derive and after the last operation
    // of a command's session
    if ((op.mode == KM_DERIVE) || (op.clear_after != 0)) begin
      generator_clear = 1'b1;
      @(negedge clk);
      generator_clear = 1'b0;
      check((u_keystream.state_r == '0) && !seeded, $sformatf(
            "%s: generator not cleared after the derive", name));
    end
  endtask

  initial begin
    string ops_file;
    string lanes_file;
    int unsigned count;

    if (!$value$plusargs("ops=%s", ops_file)) begin
      $fatal(1, "missing +ops=FILE");
    end
    if (!$value$plusargs("lanes=%s", lanes_file)) begin
      $fatal(1, "missing +lanes=FILE");
    end
    for (int i = 0; i < MAX_OPS; i++) begin
      ops[i] = '0;
      ops[i].kind = OP_END;
    end
    $readmemh(ops_file, ops);
    $readmemh(lanes_file, lane_mem);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check(!busy, "unit busy after reset");
    check_empty("reset");

    count = 0;
    while ((count < MAX_OPS) && (ops[count].kind != OP_END)) begin
      run_op(count, ops[count]);
      repeat ($urandom_range(
          3
      )) begin
        check(!busy && !done && !key_valid && !lane_ready && !out_valid,
              "unit active between operations");
        @(negedge clk);
      end
      count++;
    end
    if (count == 0) begin
      $fatal(1, "no operations in %s", ops_file);
    end

    // A clear zeroes every share, the tag and the generator
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    check_empty("final clear");

    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    if ((out_checks == 0) || (quiet_checks == 0) || (step_checks == 0)) begin
      $fatal(1, "TEST FAILED: no output lane, quiet port or generator step was checked");
    end
    $display("TEST PASSED: %0d checks, %0d operations, %0d generator seeds", checks, count,
             reseeds);
    $display("  %0d output lanes, %0d quiet output cycles, %0d generator steps checked",
             out_checks, quiet_checks, step_checks);
    $finish;
  end

endmodule
