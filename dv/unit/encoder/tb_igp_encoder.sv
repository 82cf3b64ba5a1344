// Encoder unit testbench

module tb_igp_encoder;
  import igp_pkg::*;

  localparam int unsigned CASES = 4;
  localparam int unsigned FEEDS = GC_LEVELS * RS_N;
  localparam int unsigned LANES = RS_N;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned RATE_LANES = 17;
  localparam int unsigned PERMUTE_CYCLES = 144;
  // Five work RAM rows per block on a port with one read per cycle
  localparam int unsigned BLOCK_READS = 5;
  localparam int unsigned LEVEL2_SPACING =
      (BLOCK_READS > RM_LEVEL2_CYCLES) ? BLOCK_READS : RM_LEVEL2_CYCLES;
  // Level 1 ends this long after its last block in the fixed timing
  localparam int unsigned LEVEL_DONE_DELAY = 400;
  localparam int unsigned LEVEL_DONE_RANDOM_MAX = 60;

  // Lane and block timing of the environment
  typedef enum int unsigned {
    TIMED  = 0,
    RANDOM = 1
  } mode_e;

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
  logic [SYM_INDEX_W-1:0] cw_index = '0;
  logic [RM_N-1:0] cw_bits;
  logic ram_req;
  logic ram_we;
  logic [WRAM_ADDR_W-1:0] ram_addr;
  logic [WRAM_DATA_W-1:0] ram_wdata;
  logic [WRAM_DATA_W-1:0] ram_wmask;
  logic ram_gnt;
  logic [WRAM_DATA_W-1:0] ram_rdata;
  logic feed_valid;
  logic [RM_N-1:0] feed_y;
  logic [CLASS_W*RM_N-1:0] feed_cls;
  logic [FEED_INDEX_W-1:0] feed_index;
  logic feed_ready;
  logic level_done = 1'b0;
  logic [SYM_INDEX_W-1:0] cand_index;
  logic [GF_M-1:0] cand_symbol;
  logic cand_bit;
  logic [GF_M:0] cand_noise;
  logic cand_read;
  logic lane_valid;
  logic [LANE_W-1:0] lane_a;
  logic [LANE_W-1:0] lane_b;
  logic lane_last;
  logic lane_ready;
  logic [REFRESH_W-1:0] refresh = '0;
  logic refresh_valid = 1'b1;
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
      .i_cw_index     (cw_index),
      .o_cw_bits      (cw_bits),
      .o_ram_req      (ram_req),
      .o_ram_we       (ram_we),
      .o_ram_addr     (ram_addr),
      .o_ram_wdata    (ram_wdata),
      .o_ram_wmask    (ram_wmask),
      .i_ram_gnt      (ram_gnt),
      .i_ram_rdata    (ram_rdata),
      .o_feed_valid   (feed_valid),
      .o_feed_y       (feed_y),
      .o_feed_cls     (feed_cls),
      .o_feed_index   (feed_index),
      .i_feed_ready   (feed_ready),
      .i_level_done   (level_done),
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
      .i_refresh_valid(refresh_valid),
      .o_fsm_err      (fsm_err)
  );

  // Vectors from the Python model. A block value is (a_b << 1) | s_b.
  logic [31:0] ent_mem[CASES*MSG_WORDS];
  logic [WRAM_DATA_W-1:0] ram_init[CASES*WRAM_ROWS];
  logic [7:0] cw_mem[CASES*RS_N];
  logic [RM_N-1:0] cwbits_mem[CASES*RS_N];
  logic [7:0] dec_mem[CASES*RS_N];
  logic [RM_N-1:0] y_mem[CASES*FEEDS];
  logic [CLASS_W*RM_N-1:0] cls_mem[CASES*FEEDS];
  logic [7:0] index_mem[CASES*FEEDS];
  logic [LANE_W-1:0] lane_a_mem[CASES*LANES];
  logic [LANE_W-1:0] lane_b_mem[CASES*LANES];

  logic [WRAM_DATA_W-1:0] ram[WRAM_ROWS];

  int unsigned case_index = 0;
  mode_e mode = TIMED;
  int unsigned checks = 0;
  int unsigned monitor_checks = 0;
  int unsigned errors = 0;
  int unsigned monitor_errors = 0;
  int unsigned cycle = 0;
  int unsigned ent_count = 0;
  int unsigned feed_count = 0;
  int unsigned lane_count = 0;
  int unsigned read_count = 0;
  int unsigned cand_read_count = 0;
  int unsigned last_feed_cycle = 0;
  int unsigned pass0_end_cycle = 0;
  int unsigned level_done_cycle = 0;
  int unsigned pass1_first_cycle = 0;
  int unsigned start_cycle = 0;
  int unsigned decoder_timer = 0;
  int unsigned level_timer = 0;
  int unsigned rate_count = 0;
  int unsigned permute_timer = 0;
  logic [REFRESH_W-1:0] last_refresh = '0;
  bit refresh_seen[logic [REFRESH_W-1:0]];
  bit level_seen = 1'b0;
  bit level_enable = 1'b1;
  logic grant_allow = 1'b1;
  logic ent_allow = 1'b1;
  logic feed_allow = 1'b1;
  logic lane_allow = 1'b1;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // Random stalls, or a decoder pair and a Keccak unit with fixed timing
  always @(posedge clk) begin
    if (mode == RANDOM) begin
      grant_allow <= ($urandom_range(3) != 0);
      ent_allow   <= ($urandom_range(2) == 0);
      feed_allow  <= ($urandom_range(4) == 0);
      lane_allow  <= ($urandom_range(2) != 0);
    end else begin
      grant_allow <= 1'b1;
      ent_allow   <= 1'b1;
      feed_allow  <= 1'b1;
      lane_allow  <= 1'b1;
    end
  end

  // Fresh refresh word every cycle, each one noted for the lane check
  always @(posedge clk) begin
    logic [REFRESH_W-1:0] word;
    word = {$urandom, $urandom};
    refresh <= word;
    refresh_seen[word] = 1'b1;
  end

  assign ram_gnt = ram_req && grant_allow;
  assign ent_ack = ent_req && ent_allow;
  assign ent_data = ent_mem[case_index*MSG_WORDS+(ent_count%MSG_WORDS)];
  assign feed_ready = feed_allow && (decoder_timer == 0);
  assign lane_ready = lane_allow && (permute_timer == 0);

  // Drive the decoded block only in a cycle with a candidate read and noise in every other
  // cycle, so a block taken without o_cand_read corrupts a lane
  always @(posedge clk) begin
    cand_noise <= (GF_M + 1)'($urandom);
  end

  always_comb begin
    logic [7:0] decoded;
    decoded = {1'b0, cand_noise};
    if (cand_read && (cand_index < RS_N)) begin
      decoded = dec_mem[case_index*RS_N+cand_index];
    end
    cand_symbol = decoded[GF_M:1];
    cand_bit = decoded[0];
  end

  // Work RAM with one cycle of read latency
  always @(posedge clk) begin
    if (rst_n && ram_gnt) begin
      ram_rdata  <= ram[ram_addr];
      read_count <= read_count + 1;
      if (ram_we) begin
        $error("encoder wrote the work RAM at row %0d", ram_addr);
        monitor_errors++;
      end
    end else begin
      ram_rdata <= 'x;
    end
  end

  always @(posedge clk) begin
    if (rst_n && ent_ack) begin
      ent_count <= ent_count + 1;
    end
  end

  // Level-1 done of the decoder pair, some time after the last level-1 block
  always @(posedge clk) begin
    level_done <= 1'b0;
    if (!level_enable) begin
      level_timer <= 0;
    end else if (level_timer != 0) begin
      level_timer <= level_timer - 1;
      if (level_timer == 1) begin
        level_done <= 1'b1;
        level_seen <= 1'b1;
        level_done_cycle <= cycle + 1;
      end
    end
    if (rst_n && feed_valid && feed_ready && feed_count == RS_N - 1) begin
      level_timer <= (mode == TIMED) ? LEVEL_DONE_DELAY : $urandom_range(LEVEL_DONE_RANDOM_MAX, 1);
    end
  end

  // Decoder pair side: in the fixed timing, 24 cycles per level-1 block and 4 per level-2 one
  always @(posedge clk) begin
    int unsigned entry;
    int unsigned spacing;
    if (decoder_timer != 0) begin
      decoder_timer <= decoder_timer - 1;
    end
    if (rst_n && feed_valid && feed_ready) begin
      entry   = case_index * FEEDS + feed_count;
      spacing = cycle - last_feed_cycle;
      if (mode == TIMED) begin
        decoder_timer <= (feed_count < RS_N) ? RM_CYCLES - 1 : RM_LEVEL2_CYCLES - 1;
        if (feed_count != 0 && feed_count != RS_N) begin
          if (spacing != ((feed_count < RS_N) ? RM_CYCLES : LEVEL2_SPACING)) begin
            $error("block %0d came %0d cycles after the previous one", feed_count, spacing);
            monitor_errors++;
          end
          monitor_checks += 1;
        end
      end
      last_feed_cycle <= cycle;
      if (feed_count == RS_N - 1) pass0_end_cycle <= cycle;
      if (feed_count == RS_N) pass1_first_cycle <= cycle;

      if (feed_y !== y_mem[entry]) begin
        $error("case %0d feed %0d: y %h, expected %h", case_index, feed_count, feed_y,
               y_mem[entry]);
        monitor_errors++;
      end
      if (feed_cls !== cls_mem[entry]) begin
        $error("case %0d feed %0d: classes differ", case_index, feed_count);
        monitor_errors++;
      end
      if (feed_index !== FEED_INDEX_W'(index_mem[entry])) begin
        $error("case %0d feed %0d: index %0d, expected %0d", case_index, feed_count, feed_index,
               index_mem[entry]);
        monitor_errors++;
      end
      if (cand_index !== SYM_INDEX_W'(feed_count % RS_N)) begin
        $error("case %0d feed %0d: candidate index %0d", case_index, feed_count, cand_index);
        monitor_errors++;
      end
      // A level-2 block may only move once the pair has finished level 1
      if (feed_count >= RS_N && !level_seen) begin
        $error("case %0d feed %0d: level-2 block before the level-1 done", case_index, feed_count);
        monitor_errors++;
      end
      monitor_checks += 5;
      feed_count <= feed_count + 1;
    end
  end

  // Keccak side: 17 lanes, then a permutation in the fixed timing
  always @(posedge clk) begin
    logic [LANE_W-1:0] expected_a;
    logic [LANE_W-1:0] expected_b;
    logic [LANE_W-1:0] refresh_used;
    logic driven;
    if (permute_timer != 0) begin
      permute_timer <= permute_timer - 1;
    end
    if (rst_n && lane_valid && lane_ready) begin
      if (mode == TIMED) begin
        if (rate_count == RATE_LANES - 1) begin
          rate_count <= 0;
          permute_timer <= PERMUTE_CYCLES;
        end else begin
          rate_count <= rate_count + 1;
        end
      end
      // Both registers carry the same fresh word over the model's shares
      expected_a = lane_a_mem[case_index*LANES+lane_count];
      expected_b = lane_b_mem[case_index*LANES+lane_count];
      refresh_used = lane_a ^ expected_a;
      driven = refresh_seen.exists(refresh_used);
      if ((lane_a ^ lane_b) !== (expected_a ^ expected_b)) begin
        $error("case %0d lane %0d: A ^ B %h, expected %h", case_index, lane_count, lane_a ^ lane_b,
               expected_a ^ expected_b);
        monitor_errors++;
      end else if ((lane_b ^ expected_b) !== refresh_used || !driven) begin
        $error("case %0d lane %0d: A %h B %h hold no refresh word over the shares %h %h",
               case_index, lane_count, lane_a, lane_b, expected_a, expected_b);
        monitor_errors++;
      end else if (lane_count != 0 && refresh_used === last_refresh) begin
        $error("case %0d lane %0d: refresh word %h of the lane before used again", case_index,
               lane_count, refresh_used);
        monitor_errors++;
      end
      last_refresh <= refresh_used;
      if (lane_last != (lane_count == LANES - 1)) begin
        $error("case %0d lane %0d: last flag %0b", case_index, lane_count, lane_last);
        monitor_errors++;
      end
      monitor_checks += 4;
      lane_count <= lane_count + 1;
    end
  end

  // Candidate reads: one per block, in block order
  always @(posedge clk) begin
    if (rst_n && cand_read) begin
      if (cand_index !== SYM_INDEX_W'(cand_read_count)) begin
        $error("case %0d candidate read %0d: index %0d", case_index, cand_read_count, cand_index);
        monitor_errors++;
      end
      monitor_checks++;
      cand_read_count <= cand_read_count + 1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && fsm_err) begin
      $error("encoder state is not one-hot");
      monitor_errors++;
    end
  end

  // Handshake rules seen from outside. The disable sees the clear's current value, which
  // has already fallen at the edge that the clear acts on, so the antecedent excludes it.
  a_feed_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      feed_valid && !feed_ready && !clear |=> feed_valid && $stable(
      feed_y
  ) && $stable(
      feed_cls
  ) && $stable(
      feed_index
  ));
  a_lane_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      lane_valid && !lane_ready && !clear |=> lane_valid && $stable(
      lane_a
  ) && $stable(
      lane_b
  ));
  a_ram_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      ram_req && !ram_gnt && !clear |=> ram_req && $stable(
      ram_addr
  ));
  a_ent_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      ent_req && !ent_ack && !clear |=> ent_req);

  task automatic load_case(int unsigned index);
    case_index = index;
    for (int row = 0; row < WRAM_ROWS; row++) begin
      ram[row] = ram_init[index*WRAM_ROWS+row];
    end
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic pulse_start(encoder_op_e which);
    ent_count = 0;
    refresh_seen.delete();
    feed_count = 0;
    lane_count = 0;
    read_count = 0;
    rate_count = 0;
    cand_read_count = 0;
    level_seen = 1'b0;
    op <= which;
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    start_cycle = cycle;
  endtask

  task automatic pulse_clear();
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    @(posedge clk);
  endtask

  // Start one operation and count the cycles from the start to its done
  task automatic run_op(encoder_op_e which, output int unsigned cycles);
    pulse_start(which);
    while (!done) begin
      @(posedge clk);
    end
    cycles = cycle - start_cycle;
    @(posedge clk);
  endtask

  task automatic check_count(string what, int unsigned got, int unsigned expected);
    checks++;
    if (got != expected) begin
      $error("case %0d: %s %0d, expected %0d", case_index, what, got, expected);
      errors++;
    end
  endtask

  // Codeword port against RM(a_b, s_b) of the model for every block
  task automatic check_codeword(logic expect_zero);
    logic [RM_N-1:0] expected;
    logic [7:0] block;
    for (int j = 0; j < RS_N; j++) begin
      cw_index <= SYM_INDEX_W'(j);
      @(negedge clk);
      expected = expect_zero ? '0 : cwbits_mem[case_index*RS_N+j];
      checks++;
      if (cw_bits !== expected) begin
        // Bit 0 is s_b and bit 2^i is a_b[i] XOR s_b
        block = '0;
        block[0] = cw_bits[0];
        for (int i = 0; i < GF_M; i++) block[i+1] = cw_bits[1<<i] ^ cw_bits[0];
        $error("case %0d block %0d: a %0d s %0d, expected a %0d s %0d", case_index, j,
               block[GF_M:1], block[0], expect_zero ? 0 : cw_mem[case_index*RS_N+j][GF_M:1],
               expect_zero ? 0 : cw_mem[case_index*RS_N+j][0]);
        errors++;
      end
    end
  endtask

  int unsigned draw_cycles;
  int unsigned feed_cycles;
  int unsigned pass0_cycles;
  int unsigned pass1_cycles;
  int unsigned level_gap;
  int unsigned rebuild_cycles;
  int unsigned ref_cycles[5];

  initial begin
    $readmemh("ent.hex", ent_mem);
    $readmemh("ram.hex", ram_init);
    $readmemh("cw.hex", cw_mem);
    $readmemh("cwbits.hex", cwbits_mem);
    $readmemh("dec.hex", dec_mem);
    $readmemh("y.hex", y_mem);
    $readmemh("cls.hex", cls_mem);
    $readmemh("index.hex", index_mem);
    $readmemh("lane_a.hex", lane_a_mem);
    $readmemh("lane_b.hex", lane_b_mem);

    for (int round = 0; round < 2; round++) begin
      mode = mode_e'(round);
      for (int unsigned index = 0; index < CASES; index++) begin
        load_case(index);
        do_reset();
        $display("[%0d] case %0d, %s timing", cycle, index, (mode == TIMED) ? "fixed" : "random");

        run_op(ENC_DRAW, draw_cycles);
        check_count("entropy words", ent_count, MSG_WORDS);
        check_codeword(1'b0);

        run_op(ENC_FEED, feed_cycles);
        check_count("fed blocks", feed_count, FEEDS);
        check_count("feed reads", read_count, BLOCK_READS * FEEDS);
        check_count("candidate reads in the feed", cand_read_count, 0);
        pass0_cycles = pass0_end_cycle - start_cycle;
        pass1_cycles = start_cycle + feed_cycles - level_done_cycle;
        level_gap = pass1_first_cycle - level_done_cycle;
        checks++;
        if (level_gap == 0 || pass1_first_cycle < level_done_cycle) begin
          $error("case %0d: first level-2 block %0d cycles after the level-1 done", index,
                 level_gap);
          errors++;
        end

        run_op(ENC_REBUILD, rebuild_cycles);
        check_count("lanes", lane_count, LANES);
        check_count("rebuild reads", read_count, LANES);
        check_count("candidate reads", cand_read_count, RS_N);
        $display("  draw %0d, pass 0 %0d (start to block 46), level-1 done to block 47 %0d,",
                 draw_cycles, pass0_cycles, level_gap);
        $display("  pass 1 %0d (level-1 done to done), rebuild %0d cycles", pass1_cycles,
                 rebuild_cycles);

        // The schedule depends on no data
        if (mode == TIMED) begin
          if (index == 0) begin
            ref_cycles = '{draw_cycles, pass0_cycles, level_gap, pass1_cycles, rebuild_cycles};
          end else begin
            check_count("draw cycles", draw_cycles, ref_cycles[0]);
            check_count("pass 0 cycles", pass0_cycles, ref_cycles[1]);
            check_count("level-1 done to block 47", level_gap, ref_cycles[2]);
            check_count("pass 1 cycles", pass1_cycles, ref_cycles[3]);
            check_count("rebuild cycles", rebuild_cycles, ref_cycles[4]);
          end
        end

        // Clear zeroes the codeword and the feed register
        pulse_clear();
        check_codeword(1'b1);
        checks++;
        if (feed_y !== '0 || feed_cls !== '0 || feed_index !== '0 || busy) begin
          $error("case %0d: datapath not cleared", index);
          errors++;
        end
      end
    end

    // Clear in level 1 of a feed, while waiting for the level-1 done, and in a rebuild
    mode = RANDOM;
    load_case(0);
    do_reset();
    $display("[%0d] clear in mid-operation", cycle);
    run_op(ENC_DRAW, draw_cycles);
    pulse_start(ENC_FEED);
    repeat (150) @(posedge clk);
    pulse_clear();
    checks++;
    if (busy || feed_valid || ram_req || feed_y !== '0) begin
      $error("feed did not stop on clear");
      errors++;
    end

    run_op(ENC_DRAW, draw_cycles);
    check_codeword(1'b0);
    level_enable = 1'b0;
    pulse_start(ENC_FEED);
    while (feed_count < RS_N) @(posedge clk);
    repeat (20) @(posedge clk);
    pulse_clear();
    level_enable = 1'b1;
    checks++;
    if (busy || feed_valid || ram_req || feed_y !== '0 || feed_cls !== '0) begin
      $error("feed did not stop on clear before level 2");
      errors++;
    end

    run_op(ENC_DRAW, draw_cycles);
    run_op(ENC_FEED, feed_cycles);
    check_count("fed blocks after clear", feed_count, FEEDS);
    pulse_start(ENC_REBUILD);
    repeat (40) @(posedge clk);
    pulse_clear();
    checks++;
    if (busy || lane_valid || ram_req) begin
      $error("rebuild did not stop on clear");
      errors++;
    end
    run_op(ENC_DRAW, draw_cycles);
    run_op(ENC_REBUILD, rebuild_cycles);
    check_count("lanes after clear", lane_count, LANES);
    check_count("candidate reads after clear", cand_read_count, RS_N);

    checks += monitor_checks;
    errors += monitor_errors;
    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $display("TEST PASSED: %0d checks", checks);
    $finish;
  end

endmodule
