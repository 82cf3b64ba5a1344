// Encoder unit testbench

module tb_igp_encoder;
  import igp_pkg::*;

  localparam int unsigned CASES = 4;
  localparam int unsigned LANES = 2 * RS_N;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned RATE_LANES = 17;
  localparam int unsigned PERMUTE_CYCLES = 25;

  // Lane and symbol timing of the environment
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
  logic [SYM_INDEX_W-1:0] feed_index;
  logic feed_ready;
  logic [SYM_INDEX_W-1:0] cand_index;
  logic [GF_M-1:0] cand_symbol;
  logic [GF_M-1:0] cand_noise;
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
      .o_cand_index   (cand_index),
      .i_cand_symbol  (cand_symbol),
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

  // Vectors from the Python model
  logic [31:0] ent_mem[CASES*MSG_WORDS];
  logic [WRAM_DATA_W-1:0] ram_init[CASES*WRAM_ROWS];
  logic [GF_M-1:0] cw_mem[CASES*RS_N];
  logic [RM_N-1:0] cwbits_mem[CASES*RS_N];
  logic [GF_M-1:0] dec_mem[CASES*RS_N];
  logic [RM_N-1:0] y_mem[CASES*RS_N];
  logic [CLASS_W*RM_N-1:0] cls_mem[CASES*RS_N];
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
  int unsigned decoder_timer = 0;
  int unsigned rate_count = 0;
  int unsigned permute_timer = 0;
  logic [REFRESH_W-1:0] last_refresh = '0;
  bit refresh_seen[logic [REFRESH_W-1:0]];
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

  // Random stalls, or a decoder and a Keccak unit with fixed timing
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
  // Drive the decoded symbol only in a cycle with a candidate read and noise in every other
  // cycle, so a symbol taken without o_cand_read corrupts a lane.
  always @(posedge clk) begin
    cand_noise <= GF_M'($urandom);
  end

  assign cand_symbol = (cand_read && (cand_index < RS_N)) ?
      dec_mem[case_index*RS_N+cand_index] : cand_noise;

  // Work RAM with one cycle of read latency
  always @(posedge clk) begin
    if (rst_n && ram_gnt) begin
      ram_rdata  <= ram[ram_addr];
      read_count <= read_count + 1;
      if (ram_we) begin
        $error("encoder wrote the work RAM at row %0d", ram_addr);
        monitor_errors <= monitor_errors + 1;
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

  // RM decoder side: one symbol per 56 cycles in the timed mode
  always @(posedge clk) begin
    if (decoder_timer != 0) begin
      decoder_timer <= decoder_timer - 1;
    end
    if (rst_n && feed_valid && feed_ready) begin
      if (mode == TIMED) begin
        decoder_timer <= RM_CYCLES - 1;
        if ((feed_count != 0) && (cycle - last_feed_cycle != RM_CYCLES)) begin
          $error("symbol %0d came %0d cycles after the previous one", feed_count,
                 cycle - last_feed_cycle);
          monitor_errors <= monitor_errors + 1;
        end
      end
      last_feed_cycle <= cycle;
      if (feed_y !== y_mem[case_index*RS_N+feed_count]) begin
        $error("case %0d symbol %0d: y %h, expected %h", case_index, feed_count, feed_y,
               y_mem[case_index*RS_N+feed_count]);
        monitor_errors <= monitor_errors + 1;
      end
      if (feed_cls !== cls_mem[case_index*RS_N+feed_count]) begin
        $error("case %0d symbol %0d: classes differ", case_index, feed_count);
        monitor_errors <= monitor_errors + 1;
      end
      if (feed_index !== SYM_INDEX_W'(feed_count)) begin
        $error("case %0d symbol %0d: feed index %0d", case_index, feed_count, feed_index);
        monitor_errors <= monitor_errors + 1;
      end
      monitor_checks <= monitor_checks + 3;
      feed_count <= feed_count + 1;
    end
  end

  // Keccak side: 17 lanes, then a permutation in the timed mode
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
        monitor_errors <= monitor_errors + 1;
      end else if ((lane_b ^ expected_b) !== refresh_used || !driven) begin
        $error("case %0d lane %0d: A %h B %h hold no refresh word over the shares %h %h",
               case_index, lane_count, lane_a, lane_b, expected_a, expected_b);
        monitor_errors <= monitor_errors + 1;
      end else if (lane_count != 0 && refresh_used === last_refresh) begin
        $error("case %0d lane %0d: refresh word %h of the lane before used again", case_index,
               lane_count, refresh_used);
        monitor_errors <= monitor_errors + 1;
      end
      last_refresh <= refresh_used;
      if (lane_last != (lane_count == LANES - 1)) begin
        $error("case %0d lane %0d: last flag %0b", case_index, lane_count, lane_last);
        monitor_errors <= monitor_errors + 1;
      end
      monitor_checks <= monitor_checks + 4;
      lane_count <= lane_count + 1;
    end
  end

  // Candidate reads: one per symbol, in symbol order
  always @(posedge clk) begin
    if (rst_n && cand_read) begin
      if (cand_index !== SYM_INDEX_W'(cand_read_count)) begin
        $error("case %0d candidate read %0d: index %0d", case_index, cand_read_count, cand_index);
        monitor_errors <= monitor_errors + 1;
      end
      monitor_checks  <= monitor_checks + 1;
      cand_read_count <= cand_read_count + 1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && fsm_err) begin
      $error("encoder state is not one-hot");
      monitor_errors <= monitor_errors + 1;
    end
  end

  // Handshake rules seen from outside
  a_feed_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      feed_valid && !feed_ready |=> feed_valid && $stable(
      feed_y
  ) && $stable(
      feed_cls
  ));
  a_lane_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      lane_valid && !lane_ready |=> lane_valid && $stable(
      lane_a
  ) && $stable(
      lane_b
  ));
  a_ram_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      ram_req && !ram_gnt |=> ram_req && $stable(
      ram_addr
  ));
  a_ent_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear) ent_req && !ent_ack |=> ent_req);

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

  // Start one operation and count the cycles up to its done
  task automatic run_op(encoder_op_e which, output int unsigned cycles);
    int unsigned begin_cycle;
    ent_count = 0;
    refresh_seen.delete();
    feed_count = 0;
    lane_count = 0;
    read_count = 0;
    rate_count = 0;
    cand_read_count = 0;
    op <= which;
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    begin_cycle = cycle;
    while (!done) begin
      @(posedge clk);
    end
    cycles = cycle - begin_cycle;
    @(posedge clk);
  endtask

  task automatic check_count(string what, int unsigned got, int unsigned expected);
    checks++;
    if (got != expected) begin
      $error("case %0d: %s %0d, expected %0d", case_index, what, got, expected);
      errors++;
    end
  endtask

  // Codeword port against RM(c_m) for every symbol
  task automatic check_codeword(logic expect_zero);
    logic [RM_N-1:0] expected;
    for (int j = 0; j < RS_N; j++) begin
      cw_index <= SYM_INDEX_W'(j);
      @(negedge clk);
      expected = expect_zero ? '0 : cwbits_mem[case_index*RS_N+j];
      checks++;
      if (cw_bits !== expected) begin
        $error("case %0d codeword symbol %0d: %h, expected %h (symbol %h)", case_index, j, cw_bits,
               expected, cw_mem[case_index*RS_N+j]);
        errors++;
      end
    end
  endtask

  int unsigned draw_cycles;
  int unsigned feed_cycles;
  int unsigned rebuild_cycles;
  int unsigned ref_cycles[3];
  string ent_file;

  initial begin
    $readmemh("ent.hex", ent_mem);
    $readmemh("ram.hex", ram_init);
    $readmemh("cw.hex", cw_mem);
    $readmemh("cwbits.hex", cwbits_mem);
    $readmemh("dec.hex", dec_mem);
    $readmemh("y.hex", y_mem);
    $readmemh("cls.hex", cls_mem);
    $readmemh("lane_a.hex", lane_a_mem);
    $readmemh("lane_b.hex", lane_b_mem);

    for (int pass = 0; pass < 2; pass++) begin
      mode = mode_e'(pass);
      for (int unsigned index = 0; index < CASES; index++) begin
        load_case(index);
        do_reset();
        $display("case %0d, %s timing", index, (mode == TIMED) ? "fixed" : "random");

        run_op(ENC_DRAW, draw_cycles);
        check_count("entropy words", ent_count, MSG_WORDS);
        check_codeword(1'b0);

        run_op(ENC_FEED, feed_cycles);
        check_count("fed symbols", feed_count, RS_N);
        check_count("feed reads", read_count, 10 * RS_N);
        check_count("candidate reads in the feed", cand_read_count, 0);

        run_op(ENC_REBUILD, rebuild_cycles);
        check_count("lanes", lane_count, LANES);
        check_count("rebuild reads", read_count, LANES);
        check_count("candidate reads", cand_read_count, RS_N);
        $display("  draw %0d, feed %0d, rebuild %0d cycles", draw_cycles, feed_cycles,
                 rebuild_cycles);

        // The schedule depends on no data
        if (mode == TIMED) begin
          if (index == 0) begin
            ref_cycles = '{draw_cycles, feed_cycles, rebuild_cycles};
          end else begin
            check_count("draw cycles", draw_cycles, ref_cycles[0]);
            check_count("feed cycles", feed_cycles, ref_cycles[1]);
            check_count("rebuild cycles", rebuild_cycles, ref_cycles[2]);
          end
        end

        // Clear zeroes the codeword and the feed register
        clear <= 1'b1;
        @(posedge clk);
        clear <= 1'b0;
        @(posedge clk);
        check_codeword(1'b1);
        checks++;
        if (feed_y !== '0 || feed_cls !== '0 || busy) begin
          $error("case %0d: datapath not cleared", index);
          errors++;
        end
      end
    end

    // Clear in the middle of a feed and of a rebuild, then run again
    mode = RANDOM;
    load_case(0);
    do_reset();
    $display("clear in mid-operation");
    run_op(ENC_DRAW, draw_cycles);
    op <= ENC_FEED;
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    repeat (150) @(posedge clk);
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    @(posedge clk);
    checks++;
    if (busy || feed_valid || ram_req || feed_y !== '0) begin
      $error("feed did not stop on clear");
      errors++;
    end
    run_op(ENC_DRAW, draw_cycles);
    check_codeword(1'b0);
    run_op(ENC_FEED, feed_cycles);
    check_count("fed symbols after clear", feed_count, RS_N);
    op <= ENC_REBUILD;
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    repeat (40) @(posedge clk);
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    @(posedge clk);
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
