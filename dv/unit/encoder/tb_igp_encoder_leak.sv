// Encoder lane leakage testbench

module tb_igp_encoder_leak;
  import igp_pkg::*;

  localparam int unsigned MAX_RUNS = 2000;
  localparam int unsigned LANES = RS_N;
  localparam int unsigned REGISTERS = 2;
  localparam int unsigned RATE_LANES = 17;
  localparam int unsigned PERMUTE_CYCLES = 144;
  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned GROUP_FIXED = 0;
  localparam int unsigned REPORT_LARGEST = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic clear = 1'b0;
  logic start = 1'b0;
  encoder_op_e op = ENC_DRAW;
  logic busy;
  logic done;
  logic ent_req;
  logic ent_ack;
  logic [31:0] ent_data;
  logic [RM_N-1:0] cw_bits;
  logic ram_req;
  logic ram_we;
  logic [WRAM_ADDR_W-1:0] ram_addr;
  logic [WRAM_DATA_W-1:0] ram_wdata;
  logic [WRAM_DATA_W-1:0] ram_wmask;
  logic [WRAM_DATA_W-1:0] ram_rdata;
  logic feed_valid;
  logic [RM_N-1:0] feed_y;
  logic [CLASS_W*RM_N-1:0] feed_cls;
  logic [FEED_INDEX_W-1:0] feed_index;
  logic [SYM_INDEX_W-1:0] cand_index;
  logic [GF_M-1:0] cand_symbol;
  logic cand_bit;
  logic cand_read;
  logic lane_valid;
  logic [LANE_W-1:0] lane_a;
  logic [LANE_W-1:0] lane_b;
  logic lane_last;
  logic lane_ready;
  logic [REFRESH_W-1:0] refresh = '0;
  logic fsm_err;

  igp_encoder dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_clear        (clear),
      .i_start        (start),
      .i_op           (op),
      .o_busy         (busy),
      .o_done         (done),
      .o_ent_req      (ent_req),
      .i_ent_ack      (ent_ack),
      .i_ent_data     (ent_data),
      .i_cw_index     ('0),
      .o_cw_bits      (cw_bits),
      .o_ram_req      (ram_req),
      .o_ram_we       (ram_we),
      .o_ram_addr     (ram_addr),
      .o_ram_wdata    (ram_wdata),
      .o_ram_wmask    (ram_wmask),
      .i_ram_gnt      (ram_req),
      .i_ram_rdata    (ram_rdata),
      .o_feed_valid   (feed_valid),
      .o_feed_y       (feed_y),
      .o_feed_cls     (feed_cls),
      .o_feed_index   (feed_index),
      .i_feed_ready   (1'b0),
      .i_level_done   (1'b0),
      .o_cand_index   (cand_index),
      .i_cand_symbol  (cand_symbol),
      .i_cand_bit     (cand_bit),
      .o_cand_read    (cand_read),
      .o_lane_valid   (lane_valid),
      .o_lane_a       (lane_a),
      .o_lane_b       (lane_b),
      .o_lane_last    (lane_last),
      .i_lane_ready   (lane_ready),
      .i_refresh      (refresh),
      .i_refresh_valid(1'b1),
      .o_fsm_err      (fsm_err)
  );

  // Runs from the Python model
  logic [3:0] group_mem[MAX_RUNS];
  logic [31:0] ent_mem[MAX_RUNS*MSG_WORDS];
  logic [7:0] dec_mem[MAX_RUNS*RS_N];
  logic [WRAM_DATA_W-1:0] rows_mem[MAX_RUNS*REC_ROWS];
  logic [LANE_W-1:0] lane_a_mem[MAX_RUNS*LANES];
  logic [LANE_W-1:0] lane_b_mem[MAX_RUNS*LANES];

  int unsigned runs = 0;
  real bound = 0.0;
  int unsigned run_index = 0;
  int unsigned cycle = 0;
  int unsigned ent_count = 0;
  int unsigned lane_count = 0;
  int unsigned rate_count = 0;
  int unsigned permute_timer = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  // Toggle counts of each lane register between lane transfers, per run and position
  bit counting = 1'b0;
  logic [LANE_W-1:0] previous[REGISTERS];
  int unsigned pending[REGISTERS];
  int unsigned toggles[MAX_RUNS][REGISTERS][LANES];

  // Refresh words found in the lanes of the current run
  logic [LANE_W-1:0] refresh_seen[$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  // Fresh refresh word every cycle
  always @(posedge clk) refresh <= {$urandom, $urandom};

  // Entropy, work RAM and candidate symbols of the current run
  assign ent_ack = ent_req;
  assign ent_data = ent_mem[run_index*MSG_WORDS+(ent_count%MSG_WORDS)];
  // Decoded block (a_b << 1) | s_b
  assign cand_symbol = (cand_index < RS_N) ? dec_mem[run_index*RS_N+cand_index][GF_M:1] : '0;
  assign cand_bit = (cand_index < RS_N) ? dec_mem[run_index*RS_N+cand_index][0] : 1'b0;

  always @(posedge clk) begin
    if (rst_n && ent_ack) ent_count <= ent_count + 1;
    if (rst_n && ram_req) begin
      ram_rdata <= (ram_addr < REC_ROWS) ? rows_mem[run_index*REC_ROWS+ram_addr] : '0;
    end
  end

  // Keccak side with fixed timing: 17 lanes, then a permutation
  assign lane_ready = (permute_timer == 0);

  always @(posedge clk) begin
    if (permute_timer != 0) permute_timer <= permute_timer - 1;
    if (rst_n && lane_valid && lane_ready) begin
      if (rate_count == RATE_LANES - 1) begin
        rate_count <= 0;
        permute_timer <= PERMUTE_CYCLES;
      end else begin
        rate_count <= rate_count + 1;
      end
    end
  end

  // Count register toggles, and check every lane pair against the model
  always @(posedge clk) begin
    logic [LANE_W-1:0] value[REGISTERS];
    logic [LANE_W-1:0] applied;
    bit reused;
    value[0] = lane_a;
    value[1] = lane_b;
    if (counting) begin
      for (int unsigned r = 0; r < REGISTERS; r++) begin
        pending[r] += $countones(value[r] ^ previous[r]);
        previous[r] = value[r];
      end
      if (lane_valid && lane_ready) begin
        if (lane_count < LANES) begin
          for (int unsigned r = 0; r < REGISTERS; r++)
          toggles[run_index][r][lane_count] = pending[r];
          checks++;
          if ((lane_a ^ lane_b) !== (lane_a_mem[run_index*LANES+lane_count] ^
                                     lane_b_mem[run_index*LANES+lane_count])) begin
            if (errors < 10)
              $error("run %0d lane %0d: A ^ B %h", run_index, lane_count, lane_a ^ lane_b);
            errors++;
          end

          // Every lane takes a refresh word of its own. Without it lane A holds a random
          // RM(1,6) codeword plus the response, whose toggle count has the same mean and
          // variance for every response, so the t-test below cannot see a missing word.
          applied = lane_a ^ lane_a_mem[run_index*LANES+lane_count];
          reused = 1'b0;
          foreach (refresh_seen[i]) reused |= (refresh_seen[i] == applied);
          checks++;
          if ((applied == '0) || reused) begin
            if (errors < 10)
              $error("run %0d lane %0d: refresh word %h missing or used before", run_index,
                     lane_count, applied);
            errors++;
          end
          refresh_seen.push_back(applied);
        end
        pending = '{default: 0};
        lane_count++;
      end
    end
  end

  task automatic pulse_start(encoder_op_e which);
    op <= which;
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    while (!done) @(posedge clk);
    @(posedge clk);
  endtask

  // One rebuild: draw the mask codeword, then stream the lanes
  task automatic rebuild(int unsigned index);
    run_index  = index;
    ent_count  = 0;
    lane_count = 0;
    rate_count = 0;
    refresh_seen.delete();
    pulse_start(ENC_DRAW);
    checks++;
    if (ent_count != MSG_WORDS) begin
      $error("run %0d: %0d entropy words", index, ent_count);
      errors++;
    end
    previous[0] = lane_a;
    previous[1] = lane_b;
    pending = '{default: 0};
    counting = 1'b1;
    pulse_start(ENC_REBUILD);
    counting = 1'b0;
    checks++;
    if (lane_count != LANES) begin
      $error("run %0d: %0d lanes", index, lane_count);
      errors++;
    end
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    @(posedge clk);
  endtask

  function automatic real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // Welch's t of the centred squares, fixed group against random group
  function automatic real welch_t(int unsigned r, int unsigned position);
    real pooled = 0.0;
    real sum[2] = '{0.0, 0.0};
    real square[2] = '{0.0, 0.0};
    int unsigned count[2] = '{0, 0};
    real mean[2];
    real variance[2];
    real spread;
    for (int unsigned i = 0; i < runs; i++) pooled += real'(toggles[i][r][position]);
    pooled /= real'(runs);
    for (int unsigned i = 0; i < runs; i++) begin
      int unsigned g = (group_mem[i] == GROUP_FIXED) ? 0 : 1;
      real y = (real'(toggles[i][r][position]) - pooled) ** 2;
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
    if (spread == 0.0) return (mean[0] == mean[1]) ? 0.0 : 1.0e9;
    return (mean[0] - mean[1]) / $sqrt(spread);
  endfunction

  initial begin
    int handle;
    real t[REGISTERS][LANES];
    real largest[REGISTERS];
    static int unsigned over = 0;
    static string name[REGISTERS] = '{"lane A", "lane B"};

    handle = $fopen("leak.txt", "r");
    if (handle == 0) $fatal(1, "leak.txt missing");
    if ($fscanf(handle, "%d %f", runs, bound) != 2) $fatal(1, "leak.txt unreadable");
    $fclose(handle);
    if (runs == 0 || runs > MAX_RUNS) $fatal(1, "%0d runs, at most %0d", runs, MAX_RUNS);
    $readmemh("leak_group.hex", group_mem);
    $readmemh("leak_ent.hex", ent_mem);
    $readmemh("leak_dec.hex", dec_mem);
    $readmemh("leak_rows.hex", rows_mem);
    $readmemh("leak_lane_a.hex", lane_a_mem);
    $readmemh("leak_lane_b.hex", lane_b_mem);
    $display("%0d rebuilds, |t| bound %f", runs, bound);

    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int unsigned i = 0; i < runs; i++) begin
      rebuild(i);
      if (i % 100 == 99) $display("[%0d] %0d of %0d rebuilds", cycle, i + 1, runs);
    end

    // Test every register at every position
    for (int unsigned r = 0; r < REGISTERS; r++) begin
      largest[r] = 0.0;
      for (int unsigned k = 0; k < LANES; k++) begin
        t[r][k] = welch_t(r, k);
        if (magnitude(t[r][k]) > magnitude(largest[r])) largest[r] = t[r][k];
        if (magnitude(t[r][k]) >= bound) begin
          if (over < REPORT_LARGEST) $display("%s lane %0d: t = %f", name[r], k, t[r][k]);
          over++;
        end
      end
      $display("%s: largest |t| %f over %0d positions", name[r], magnitude(largest[r]), LANES);
    end
    checks += REGISTERS * LANES;
    if (over != 0) begin
      $error("%0d of %0d positions at or over the bound %f", over, REGISTERS * LANES, bound);
      errors++;
    end
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors in %0d checks", errors, checks);
    $display("TEST PASSED: %0d checks", checks);
    $finish;
  end

endmodule
