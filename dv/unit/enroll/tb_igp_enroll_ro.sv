// Enrollment engine RO mode testbench

module tb_igp_enroll_ro;
  import igp_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int unsigned LANES = PUF_WORDS / 2;
  localparam int unsigned RECORD_SYM_ROWS = REC_ROWS - REC_SYM_ROW0;
  localparam int unsigned TB_CLIENT = WC_HELPER;
  localparam int unsigned NOISE_CLIENT = WC_PUF;
  localparam int unsigned ACCUM_WRITES = 2 * PUF_WORDS;
  localparam int unsigned MAJORITY_WRITES = LANES + REC_PAD_ROWS;
  localparam int unsigned CLEAR_WORDS = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic clear = 1'b0;

  // Work RAM
  logic wipe = 1'b0;
  logic wipe_busy;
  logic range_busy;
  logic [NUM_WRAM_CLIENTS-1:0] ram_req;
  logic [NUM_WRAM_CLIENTS-1:0] ram_we;
  logic [NUM_WRAM_CLIENTS-1:0][WRAM_ADDR_W-1:0] ram_addr;
  logic [NUM_WRAM_CLIENTS-1:0][WRAM_DATA_W-1:0] ram_wdata;
  logic [NUM_WRAM_CLIENTS-1:0][WRAM_DATA_W-1:0] ram_wmask;
  logic [NUM_WRAM_CLIENTS-1:0] ram_gnt;
  logic [WRAM_DATA_W-1:0] ram_rdata;
  logic wram_busy;
  logic wram_fsm_err;
  logic tb_req = 1'b0;
  logic tb_we = 1'b0;
  logic [WRAM_ADDR_W-1:0] tb_addr = '0;
  logic [WRAM_DATA_W-1:0] tb_wdata = '0;
  logic noise_on = 1'b0;
  logic noise_req = 1'b0;
  logic [WRAM_ADDR_W-1:0] noise_addr = '0;

  // Enrollment engine
  logic enroll_start = 1'b0;
  logic enroll_majority = 1'b0;
  logic enroll_first = 1'b0;
  logic enroll_ro = 1'b0;
  logic enroll_busy;
  logic enroll_done;
  logic word_valid = 1'b0;
  logic [PUF_ADDR_W-1:0] word_index = '0;
  logic [PUF_WORD_W-1:0] word_a = '0;
  logic [PUF_WORD_W-1:0] word_b = '0;
  logic [2*PUF_WORD_W-1:0] word_cls = '0;
  logic word_ready;
  logic ent_req;
  logic [SYM_INDEX_W-1:0] cw_index;
  logic [RM_N-1:0] cw_bits;
  logic lane_valid;
  logic [LANE_W-1:0] lane_a;
  logic [LANE_W-1:0] lane_b;
  logic lane_last;
  logic lane_ready;
  logic [REFRESH_W-1:0] refresh = '0;
  logic refresh_valid = 1'b1;
  logic [REFRESH_W-1:0] last_refresh = '0;
  logic [LANE_W-1:0] taken_a = '0;
  logic [LANE_W-1:0] taken_b = '0;
  bit refresh_seen[logic [REFRESH_W-1:0]];
  logic enroll_fsm_err;

  // Vectors from the Python model
  logic [PUF_WORD_W-1:0] word_mem[PUF_WORDS];
  logic [PUF_WORD_W-1:0] share_mem[PUF_WORDS];
  logic [2*PUF_WORD_W-1:0] class_mem[PUF_WORDS];
  logic [RM_N-1:0] cw_mem[RS_N];
  logic [WRAM_DATA_W-1:0] accum_mem[RECORD_SYM_ROWS];
  logic [WRAM_DATA_W-1:0] record_mem[RECORD_SYM_ROWS];
  logic [LANE_W-1:0] lane_mem[LANES];
  logic [WRAM_DATA_W-1:0] fill_mem[WRAM_ROWS];

  int unsigned cycle = 0;
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned monitor_checks = 0;
  int unsigned monitor_errors = 0;
  int unsigned lane_count = 0;
  int unsigned ent_count = 0;
  int unsigned enroll_writes = 0;
  int unsigned enroll_reads = 0;
  int unsigned idle_checks = 0;

  // Word driver state
  logic feed_reset = 1'b0;
  int unsigned feed_limit = 0;
  int unsigned feed_next = 0;
  int unsigned feed_taken = 0;
  logic lane_allow = 1'b0;

  igp_wram u_wram (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_wipe       (wipe),
      .o_wipe_busy  (wipe_busy),
      .i_range_wipe (1'b0),
      .i_range_first('0),
      .i_range_last ('0),
      .o_range_busy (range_busy),
      .i_req        (ram_req),
      .i_we         (ram_we),
      .i_addr       (ram_addr),
      .i_wdata      (ram_wdata),
      .i_wmask      (ram_wmask),
      .o_gnt        (ram_gnt),
      .o_rdata      (ram_rdata),
      .o_busy       (wram_busy),
      .o_fsm_err    (wram_fsm_err)
  );

  igp_enroll u_enroll (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_clear        (clear),
      .i_start        (enroll_start),
      .i_majority     (enroll_majority),
      .i_first        (enroll_first),
      .i_ro           (enroll_ro),
      .o_busy         (enroll_busy),
      .o_done         (enroll_done),
      .i_word_valid   (word_valid),
      .i_word_index   (word_index),
      .i_word_a       (word_a),
      .i_word_b       (word_b),
      .i_word_cls     (word_cls),
      .o_word_ready   (word_ready),
      .o_ram_req      (ram_req[WC_ENROLL]),
      .o_ram_we       (ram_we[WC_ENROLL]),
      .o_ram_addr     (ram_addr[WC_ENROLL]),
      .o_ram_wdata    (ram_wdata[WC_ENROLL]),
      .o_ram_wmask    (ram_wmask[WC_ENROLL]),
      .i_ram_gnt      (ram_gnt[WC_ENROLL]),
      .i_ram_rdata    (ram_rdata),
      .o_ent_req      (ent_req),
      .i_ent_ack      (ent_req),
      .i_ent_data     (32'hdead_beef),
      .o_cw_index     (cw_index),
      .i_cw_bits      (cw_bits),
      .o_lane_valid   (lane_valid),
      .o_lane_a       (lane_a),
      .o_lane_b       (lane_b),
      .o_lane_last    (lane_last),
      .i_lane_ready   (lane_ready),
      .i_refresh      (refresh),
      .i_refresh_valid(refresh_valid),
      .o_fsm_err      (enroll_fsm_err)
  );

  // Reads of a higher-priority client that steal grants from the engine
  assign ram_req[NOISE_CLIENT] = noise_req;
  assign ram_we[NOISE_CLIENT] = 1'b0;
  assign ram_addr[NOISE_CLIENT] = noise_addr;
  assign ram_wdata[NOISE_CLIENT] = '0;
  assign ram_wmask[NOISE_CLIENT] = '0;

  // Idle encoder and engine, and the testbench on the helper slot
  assign ram_req[WC_ENCODER] = 1'b0;
  assign ram_we[WC_ENCODER] = 1'b0;
  assign ram_addr[WC_ENCODER] = '0;
  assign ram_wdata[WC_ENCODER] = '0;
  assign ram_wmask[WC_ENCODER] = '0;
  assign ram_req[WC_PKA] = 1'b0;
  assign ram_we[WC_PKA] = 1'b0;
  assign ram_addr[WC_PKA] = '0;
  assign ram_wdata[WC_PKA] = '0;
  assign ram_wmask[WC_PKA] = '0;
  assign ram_req[TB_CLIENT] = tb_req;
  assign ram_we[TB_CLIENT] = tb_we;
  assign ram_addr[TB_CLIENT] = tb_addr;
  assign ram_wdata[TB_CLIENT] = tb_wdata;
  assign ram_wmask[TB_CLIENT] = '1;

  assign cw_bits = (cw_index < RS_N) ? cw_mem[cw_index] : '0;
  assign lane_ready = lane_allow;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // Random lane stalls and grant thieves. A noise read is held until granted.
  always @(posedge clk) begin
    lane_allow <= ($urandom_range(3) != 0);
    if (!rst_n || !noise_on) begin
      noise_req <= 1'b0;
    end else if (!noise_req || ram_gnt[NOISE_CLIENT]) begin
      noise_req  <= ($urandom_range(2) == 0);
      noise_addr <= WRAM_ADDR_W'($urandom_range(WRAM_ROWS - 1));
    end
  end

  // Offer words in order with random gaps, each held until taken. The port carries
  // random data while no word is offered.
  always @(posedge clk) begin
    int unsigned index;
    if (!rst_n || feed_reset) begin
      word_valid <= 1'b0;
      feed_next  <= 0;
      feed_taken <= 0;
    end else begin
      index = feed_next;
      if (word_valid && word_ready) begin
        index++;
        feed_taken <= feed_taken + 1;
      end
      feed_next <= index;
      if (word_valid && !word_ready) begin
        word_valid <= 1'b1;
      end else if ((index < feed_limit) && ($urandom_range(2) != 0)) begin
        word_valid <= 1'b1;
        word_index <= PUF_ADDR_W'(index);
        word_a <= share_mem[index];
        word_b <= share_mem[index] ^ word_mem[index];
        word_cls <= class_mem[index];
      end else begin
        word_valid <= 1'b0;
        word_index <= PUF_ADDR_W'($urandom);
        word_a <= $urandom;
        word_b <= $urandom;
        word_cls <= {$urandom, $urandom};
      end
    end
  end

  // Fresh refresh word every cycle, each one noted for the lane check
  always @(posedge clk) begin
    logic [REFRESH_W-1:0] word;
    word = {$urandom, $urandom};
    refresh <= word;
    refresh_seen[word] = 1'b1;
  end

  // Keccak side: every lane against the model's response, and no data off the lane
  always @(posedge clk) begin
    if (rst_n && lane_valid && lane_ready) begin
      if (lane_count >= LANES) begin
        $error("lane %0d beyond the response", lane_count);
        monitor_errors <= monitor_errors + 1;
      end else begin
        // Share B is a driven refresh word, fresh for every lane
        if ((lane_a ^ lane_b) !== lane_mem[lane_count]) begin
          $error("lane %0d: A ^ B %h, expected %h", lane_count, lane_a ^ lane_b,
                 lane_mem[lane_count]);
          monitor_errors <= monitor_errors + 1;
        end
        if (!refresh_seen.exists(lane_b)) begin
          $error("lane %0d: share B %h is no driven refresh word", lane_count, lane_b);
          monitor_errors <= monitor_errors + 1;
        end else if (lane_count != 0 && lane_b === last_refresh) begin
          $error("lane %0d: refresh word %h of the lane before used again", lane_count, lane_b);
          monitor_errors <= monitor_errors + 1;
        end
        last_refresh <= lane_b;
        taken_a <= lane_a;
        taken_b <= lane_b;
        if (lane_last !== (lane_count == LANES - 1)) begin
          $error("lane %0d: last flag %b", lane_count, lane_last);
          monitor_errors <= monitor_errors + 1;
        end
      end
      monitor_checks <= monitor_checks + 3;
      lane_count <= lane_count + 1;
    end

    // Between lanes the registers are clear or hold the lane last taken
    if (rst_n && !lane_valid && (lane_last || ((lane_a !== '0 || lane_b !== '0) &&
                                               (lane_a !== taken_a || lane_b !== taken_b)))) begin
      $error("lane data %h %h or last flag without a valid lane, lane taken last %h %h", lane_a,
             lane_b, taken_a, taken_b);
      monitor_errors <= monitor_errors + 1;
    end
  end

  // Work RAM accesses of the engine: writes only inside the record's block and pad rows
  always @(posedge clk) begin
    if (rst_n && ram_gnt[WC_ENROLL]) begin
      if (ram_we[WC_ENROLL]) begin
        enroll_writes <= enroll_writes + 1;
        if ((ram_addr[WC_ENROLL] < REC_SYM_ROW0) || (ram_addr[WC_ENROLL] >= REC_ROWS)) begin
          $error("engine write to row %0d", ram_addr[WC_ENROLL]);
          monitor_errors <= monitor_errors + 1;
        end
      end else begin
        enroll_reads <= enroll_reads + 1;
      end
    end
  end

  // Entropy draws and broken states
  always @(posedge clk) begin
    if (rst_n && ent_req) begin
      ent_count <= ent_count + 1;
    end
    if (rst_n && (wram_fsm_err || enroll_fsm_err)) begin
      $error("one-hot check failed");
      monitor_errors <= monitor_errors + 1;
    end
  end

  // Registers that may hold response data
  function automatic bit enroll_secrets_clear();
    return (u_enroll.buffer_r == '0) && (u_enroll.carry_r == '0) && (u_enroll.stage_a_r == '0) &&
        (u_enroll.stage_b_r == '0) && (u_enroll.tie_r == '0) && (u_enroll.response_r == '0) &&
        (u_enroll.offset_r == '0) && (u_enroll.class_r == '0);
  endfunction

  // An idle engine holds no response data, from the cycle after done or clear on
  always @(posedge clk) begin
    if (rst_n && !enroll_busy) begin
      if (!enroll_secrets_clear()) begin
        $error("idle engine holds data");
        monitor_errors <= monitor_errors + 1;
      end
      idle_checks <= idle_checks + 1;
    end
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  task automatic ram_access(input int unsigned row, input bit write,
                            input logic [WRAM_DATA_W-1:0] wdata,
                            output logic [WRAM_DATA_W-1:0] rdata);
    @(negedge clk);
    tb_req   = 1'b1;
    tb_we    = write;
    tb_addr  = WRAM_ADDR_W'(row);
    tb_wdata = wdata;
    @(posedge clk);
    while (!ram_gnt[TB_CLIENT]) begin
      @(posedge clk);
    end
    @(negedge clk);
    tb_req = 1'b0;
    tb_we  = 1'b0;
    rdata  = ram_rdata;
  endtask

  task automatic start_pass(input bit majority);
    @(negedge clk);
    enroll_start = 1'b1;
    enroll_majority = majority;
    enroll_first = !majority;
    enroll_ro = 1'b1;
    @(negedge clk);
    enroll_start = 1'b0;
    enroll_majority = 1'b0;
    enroll_first = 1'b0;
    enroll_ro = 1'b0;
  endtask

  task automatic wait_done();
    do begin
      @(posedge clk);
    end while (!enroll_done);
    @(negedge clk);
    @(negedge clk);
  endtask

  // Compare every work RAM row: the block and pad rows against the model, the rest unchanged
  task automatic check_rows(input string what,
                            ref logic [WRAM_DATA_W-1:0] expected[RECORD_SYM_ROWS]);
    logic [WRAM_DATA_W-1:0] row;
    int unsigned bad_record;
    int unsigned bad_other;
    bad_record = 0;
    bad_other  = 0;
    for (int unsigned r = 0; r < WRAM_ROWS; r++) begin
      ram_access(r, 1'b0, '0, row);
      if ((r >= REC_SYM_ROW0) && (r < REC_ROWS)) begin
        if (row !== expected[r-REC_SYM_ROW0]) begin
          bad_record++;
          $error("%s: row %0d: %h, expected %h", what, r, row, expected[r-REC_SYM_ROW0]);
        end
      end else if (row !== fill_mem[r]) begin
        bad_other++;
        $error("%s: row %0d outside the record changed to %h", what, r, row);
      end
    end
    check(bad_record == 0, $sformatf("%s: %0d record rows wrong", what, bad_record));
    check(bad_other == 0, $sformatf("%s: %0d other rows changed", what, bad_other));
    $display("%s: %0d record rows and %0d other rows compared", what, RECORD_SYM_ROWS,
             WRAM_ROWS - RECORD_SYM_ROWS);
  endtask

  initial begin
    logic [WRAM_DATA_W-1:0] row;
    int unsigned writes_before;
    int unsigned reads_before;
    int unsigned clear_from;
    int unsigned held_word;

    $readmemh("ro_words.hex", word_mem);
    $readmemh("ro_shares.hex", share_mem);
    $readmemh("ro_classes.hex", class_mem);
    $readmemh("cw.hex", cw_mem);
    $readmemh("ro_accum.hex", accum_mem);
    $readmemh("record.hex", record_mem);
    $readmemh("lanes.hex", lane_mem);
    $readmemh("fill.hex", fill_mem);

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    while (wipe_busy) begin
      @(posedge clk);
    end

    // Clear in the middle of an accumulate pass, with the work RAM wipe of a zeroize
    noise_on   = 1'b1;
    clear_from = $urandom_range(3, CLEAR_WORDS - 2);
    feed_limit = CLEAR_WORDS;
    start_pass(1'b0);
    while (feed_taken < clear_from) begin
      @(posedge clk);
    end
    do begin
      @(negedge clk);
    end while (u_enroll.carry_r == '0);
    held_word = feed_taken - 1;
    check(enroll_busy, "engine idle before the clear");
    clear = 1'b1;
    wipe = 1'b1;
    feed_reset = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    wipe = 1'b0;
    feed_reset = 1'b0;
    check(!enroll_busy && enroll_secrets_clear() && !u_enroll.ro_r,
          "clear left the engine running or holding data");
    $display("clear: word %0d held, engine idle and empty", held_word);
    noise_on = 1'b0;
    while (wipe_busy) begin
      @(posedge clk);
    end

    // Fill the work RAM with the model's pattern
    for (int unsigned r = 0; r < WRAM_ROWS; r++) begin
      ram_access(r, 1'b1, fill_mem[r], row);
    end
    $display("fill: %0d rows written", WRAM_ROWS);
    noise_on = 1'b1;

    // Accumulate pass: every word and its classes into the record
    writes_before = enroll_writes;
    reads_before = enroll_reads;
    feed_limit = PUF_WORDS;
    start_pass(1'b0);
    wait_done();
    check(feed_taken == PUF_WORDS, $sformatf("%0d words taken", feed_taken));
    check(enroll_writes - writes_before == ACCUM_WRITES, $sformatf(
          "accumulate pass: %0d writes", enroll_writes - writes_before));
    check(enroll_reads == reads_before, "accumulate pass read the work RAM");
    check(lane_count == 0, "lane sent in the accumulate pass");
    $display("accumulate: %0d words, %0d writes, cycle %0d", feed_taken,
             enroll_writes - writes_before, cycle);
    noise_on = 1'b0;
    check_rows("accumulate", accum_mem);

    // Majority pass: offsets in place and the response to the lane
    noise_on = 1'b1;
    writes_before = enroll_writes;
    reads_before = enroll_reads;
    start_pass(1'b1);
    wait_done();
    check(lane_count == LANES, $sformatf("%0d lanes sent", lane_count));
    check(enroll_writes - writes_before == MAJORITY_WRITES, $sformatf(
          "majority pass: %0d writes", enroll_writes - writes_before));
    check(enroll_reads - reads_before == LANES, $sformatf(
          "majority pass: %0d reads", enroll_reads - reads_before));
    $display("majority: %0d lanes, %0d reads, %0d writes, cycle %0d", lane_count,
             enroll_reads - reads_before, enroll_writes - writes_before, cycle);
    noise_on = 1'b0;
    check_rows("record", record_mem);
    check(ent_count == 0, $sformatf("%0d entropy requests", ent_count));
    check(idle_checks > WRAM_ROWS, $sformatf("only %0d idle cycles checked", idle_checks));

    repeat (4) @(posedge clk);
    checks += monitor_checks;
    errors += monitor_errors;
    if (errors == 0) begin
      $display("TEST PASSED: %0d checks", checks);
    end else begin
      $error("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
