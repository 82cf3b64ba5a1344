// Keccak unit testbench

module tb_igp_keccak;
  import igp_pkg::*;

  // Permutation length the unit is specified with: 24 rounds of six cycles
  localparam int unsigned ROUNDS = 24;
  localparam int unsigned ROUND_CYCLES = 6;
  localparam int unsigned PERM_CYCLES = ROUNDS * ROUND_CYCLES;
  localparam int unsigned RATE_LANES = 17;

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
    logic [7:0]       kind;
    logic [7:0]       mode;
    logic [15:0]      lanes;
    logic [15:0]      offset;
    logic [7:0]       gap;
    logic [15:0]      abort_at;
    logic [15:0]      writes;
    logic [7:0]       perms;
    logic [7:0]       squeezes;
    logic [7:0]       reseed;
    logic [KEY_W-1:0] key;
    logic [KEY_W-1:0] key_reg;
    logic [KEY_W-1:0] message;
    logic [TAG_W-1:0] tag;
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
  logic lane_valid = 1'b0;
  logic [LANE_W-1:0] lane_a = '0;
  logic [LANE_W-1:0] lane_b = '0;
  logic lane_last = 1'b0;
  logic lane_ready;
  logic key_valid;
  logic [KEY_W-1:0] key_a;
  logic [KEY_W-1:0] key_b;
  logic [TAG_W-1:0] tag;
  logic fsm_err;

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
      .o_fsm_err   (fsm_err)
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

  // Check every cycle: quiet key bus, one-hot control
  always @(negedge clk) begin
    if (rst_n) begin
      if (!key_valid && ((key_a != '0) || (key_b != '0))) begin
        errors++;
        $error("key shares not zero outside the key pulse: %h %h", key_a, key_b);
      end
      if (fsm_err || generator_fsm_err) begin
        errors++;
        $error("control state not one-hot (unit %b, generator %b)", fsm_err, generator_fsm_err);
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
    int offset;
    bit presented;
    bit in_gap;
    bit aborted;
    logic [KEY_W-1:0] key_seen;
    logic [2*LANE_W-1:0] shares;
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
    expected_work = op.writes + PERM_CYCLES * op.perms + op.squeezes;
    name = $sformatf("op %0d", number);

    // Fresh generator seed when asked for, or when the last clear took it
    if ((op.reseed != 0) || !seeded) begin
      reseed(name);
    end

    // Start pulse
    start = 1'b1;
    mode  = keccak_mode_e'(op.mode[1:0]);
    @(negedge clk);
    start = 1'b0;

    forever begin
      cycles++;
      if (cycles > OP_TIMEOUT) begin
        $fatal(1, "%s: no done after %0d cycles", name, OP_TIMEOUT);
      end

      // Abort the operation
      if ((op.kind != OP_RUN) && (cycles == op.abort_at)) begin
        lane_valid = 1'b0;
        if (op.kind == OP_CLEAR) begin
          clear = 1'b1;
          @(negedge clk);
          clear = 1'b0;
        end else begin
          rst_n = 1'b0;
          repeat (2) @(negedge clk);
          rst_n = 1'b1;
        end
        aborted = 1'b1;
        break;
      end

      // Offer the next lane, as two shares
      if (!presented && (sent < op.lanes) && ((op.gap == 0) || ($urandom_range(
              99
          ) >= op.gap))) begin
        presented = 1'b1;
        shares = lane_mem[op.offset+sent];
        lane_a = shares[2*LANE_W-1:LANE_W];
        lane_b = shares[LANE_W-1:0];
        lane_last = (sent + 1 == op.lanes);
      end
      lane_valid = presented;

      // Count the cycles the unit works, not those it waits for a lane
      if (busy && !(lane_ready && !lane_valid)) begin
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

      // Lane transfer
      if (lane_valid && lane_ready) begin
        sent++;
        last_lane_cycle = cycles;
        presented = 1'b0;
        if ((sent % RATE_LANES == 0) && (sent < op.lanes)) begin
          in_gap = 1'b1;
          gap_count = 0;
        end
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
      lane_valid = 1'b0;
    end

    lane_valid = 1'b0;
    lane_last  = 1'b0;
    @(negedge clk);

    if (aborted) begin
      check(done_count == 0, $sformatf("%s: done before the abort", name));
      check(!busy, $sformatf("%s: busy after the abort", name));
      check_empty($sformatf("%s: after the %s", name, (op.kind == OP_CLEAR) ? "clear" : "reset"));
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

    // The top clears the generator at the end of a derive
    if (op.mode == KM_DERIVE) begin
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
        check(!busy && !done && !key_valid && !lane_ready, "unit active between operations");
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
    $display("TEST PASSED: %0d checks, %0d operations, %0d generator seeds", checks, count,
             reseeds);
    $finish;
  end

endmodule
