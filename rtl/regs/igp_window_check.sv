// Reconstruct window check

module igp_window_check
  import igp_pkg::*;
  import igp_dispatch_pkg::WINDOW_STAGES;
  import igp_dispatch_pkg::STAGE_CHECK;
(
    input logic i_clk,
    input logic i_rst_n,

    // Window opening and stage events
    input logic       i_open,
    input logic       i_in_window,
    input logic [WINDOW_STAGES-1:0] i_stage_done,
    input logic       i_hlp_fail,
    input code_e      i_tag_code,
    input logic       i_window_err,

    // Scheduled rebuild end, end count and decision codes
    output logic  o_rebuild_end,
    output logic  o_end,
    output logic  o_fault,
    output code_e o_schedule_code,
    output code_e o_fault_code
);

  // The record's last beat comes three cycles before the count starts. RESULT shows the
  // result two cycles after the end count, one for the post and one for the result queue.
  localparam int unsigned FETCH_TAIL = 3;
  localparam int unsigned POST_CYCLES = 2;
  localparam int unsigned END_COUNT = WINDOW_CYCLES - FETCH_TAIL - POST_CYCLES;

  // Stage lengths of a working block, from one stage end to the next, and the encoder's
  // rebuild done ahead of the KDF's end
  localparam int unsigned TAG_CHECK_CYCLES = 8;
  localparam int unsigned HMAC_CYCLES = 623;
  localparam int unsigned KDF_CYCLES = 632;
  localparam int unsigned GMD2_CYCLES = 407;
  localparam int unsigned PASS2_CYCLES = 232;
  localparam int unsigned GMD1_CYCLES = 448;
  localparam int unsigned REBUILD_TAIL = 293;

  localparam int unsigned CHECK_END = END_COUNT;
  localparam int unsigned HMAC_END = CHECK_END - TAG_CHECK_CYCLES;
  localparam int unsigned KDF_END = HMAC_END - HMAC_CYCLES;
  localparam int unsigned GMD2_END = KDF_END - KDF_CYCLES;
  localparam int unsigned PASS2_END = GMD2_END - GMD2_CYCLES;
  localparam int unsigned GMD1_END = PASS2_END - PASS2_CYCLES;
  localparam int unsigned PASS1_END = GMD1_END - GMD1_CYCLES;
  localparam int unsigned REBUILD_END = KDF_END - REBUILD_TAIL;

  localparam int unsigned CYCLE_W = $clog2(WINDOW_CYCLES + 1);
  localparam logic [WINDOW_STAGES-1:0][CYCLE_W-1:0] STAGE_END = {
    CYCLE_W'(CHECK_END),
    CYCLE_W'(HMAC_END),
    CYCLE_W'(KDF_END),
    CYCLE_W'(GMD2_END),
    CYCLE_W'(PASS2_END),
    CYCLE_W'(GMD1_END),
    CYCLE_W'(PASS1_END)
  };

  logic [CYCLE_W-1:0] count_r;
  logic [CYCLE_W-1:0] count_nxt;
  logic [1:0] schedule_q;
  logic [1:0] schedule_nxt;
  logic [1:0] fault_q;
  logic [1:0] fault_nxt;
  logic off_count;
  logic window_end;

  // Count window cycles, one in the first cycle of stage 1
  assign window_end = i_in_window && (count_r >= CYCLE_W'(END_COUNT));

  always_comb begin
    count_nxt = '0;
    if (i_open) begin
      count_nxt = CYCLE_W'(1);
    end else if (i_in_window && !window_end) begin
      count_nxt = count_r + CYCLE_W'(1);
    end
  end

  // Keep the count in the flop wrapper, so that it stays a named register for the upset
  // tests. An upset moves the window's end, and the next stage end is then off its count.
  igp_flop #(
      .WIDTH      (CYCLE_W),
      .RESET_VALUE('0)
  ) u_count (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (count_nxt),
      .o_q    (count_r)
  );

  // Check each stage end against its count, and the tag check at the end count
  always_comb begin
    off_count = 1'b0;
    for (int unsigned stage = 0; stage < WINDOW_STAGES; stage++) begin
      if (i_stage_done[stage] && (count_r != STAGE_END[stage])) begin
        off_count = 1'b1;
      end
    end
    if (window_end && !i_stage_done[STAGE_CHECK]) begin
      off_count = 1'b1;
    end
  end

  // Update the schedule and window fault codes
  always_comb begin
    schedule_nxt = schedule_q;
    fault_nxt = fault_q;
    if (i_open) begin
      schedule_nxt = CODE_GOOD;
      fault_nxt = CODE_GOOD;
    end else if (i_in_window) begin
      if (off_count) begin
        schedule_nxt = CODE_BAD;
      end
      if (i_hlp_fail) begin
        fault_nxt = CODE_BAD;
      end
    end
  end

  igp_flop #(
      .WIDTH      (2),
      .RESET_VALUE(CODE_BAD)
  ) u_schedule_code (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (schedule_nxt),
      .o_q    (schedule_q)
  );

  igp_flop #(
      .WIDTH      (2),
      .RESET_VALUE(CODE_BAD)
  ) u_fault_code (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (fault_nxt),
      .o_q    (fault_q)
  );

  // Fault if either code will not stand good after this cycle, the tag code holds neither
  // value, or the decoder copies differ or the keystream check failed (joined in igp_regs)
  assign o_rebuild_end = i_in_window && (count_r == CYCLE_W'(REBUILD_END));
  assign o_end = window_end;
  assign o_fault = (schedule_nxt != CODE_GOOD) || (fault_nxt != CODE_GOOD) ||
      !(i_tag_code inside {CODE_GOOD, CODE_BAD}) || i_window_err;
  assign o_schedule_code = code_e'(schedule_q);
  assign o_fault_code = code_e'(fault_q);

`ifndef SYNTHESIS
  // Antecedents that span an edge also check the reset, because a reset held low for one
  // edge only has risen again before the assertions run at that edge

  // The stage ends are in order and inside the window
  initial begin
    assert (PASS1_END > 0 && PASS1_END < GMD1_END && GMD1_END < PASS2_END &&
            PASS2_END < GMD2_END && GMD2_END < REBUILD_END && REBUILD_END < KDF_END &&
            KDF_END < HMAC_END && HMAC_END < CHECK_END);
  end

  // Count only inside the window
  a_count_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && !i_in_window && !i_open |=> (count_r == '0));

  // At most one stage ends in a cycle
  a_one_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_stage_done));
`endif

endmodule
