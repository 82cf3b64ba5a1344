// Decoder pair two-copy timing harness

module ct_pair
  import igp_pkg::*;
#(
    parameter int unsigned M = 4,
    parameter int unsigned VALUE_W = 8,
    parameter int unsigned MARGIN_BITS = 7,
    parameter int unsigned FIELD_W = 4,
    parameter int unsigned POLY = 19,
    parameter int unsigned N = 12,
    parameter int unsigned T = 2,
    parameter int unsigned TRIALS = 3,
    parameter int unsigned ERASE_STEP = 2,
    parameter int unsigned INDEX_W = 4,
    parameter int unsigned FEED_INDEX_BITS = 5,
    parameter bit LEGAL_INDEX = 1'b1
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_clear,
    input logic                      i_feed_valid,
    input logic [        (1<<M)-1:0] i_feed_y_first,
    input logic [CLASS_W*(1<<M)-1:0] i_feed_cls_first,
    input logic [        (1<<M)-1:0] i_feed_y_second,
    input logic [CLASS_W*(1<<M)-1:0] i_feed_cls_second,
    input logic [FEED_INDEX_BITS-1:0] i_feed_index,
    input logic                      i_gmd_start,
    input logic [       INDEX_W-1:0] i_cand_index,
    input logic                      i_cand_read
);

  localparam int unsigned POINTS = 1 << M;
  localparam int unsigned RANK_W = 2 * MARGIN_BITS + M - 1;
  localparam int unsigned PARTIAL_W = 8;
  localparam int unsigned RM_OUT_W = 4 + M + MARGIN_BITS;
  localparam int unsigned PASS_W = GC_LEVELS * TRIALS;
  localparam int unsigned GMD_OUT_W = 4 + PASS_W + FIELD_W + 1;
  localparam logic [RM_OUT_W-1:0] RM_OUT_CLEAR = {1'b1, (RM_OUT_W - 1)'(0)};

  logic               feed_ready_first;
  logic [FIELD_W-1:0] cand_symbol_first;
  logic               cand_bit_first;
  logic               rm_busy_first;
  logic               gmd_busy_first;
  logic               pass_done_first;
  logic               level_done_first;
  logic               gmd_done_first;
  logic               gmd_fail_first;
  logic [ PASS_W-1:0] trial_pass_first;
  logic               rm_clk_req_first;
  logic               gmd_clk_req_first;
  logic               lockstep_err_first;
  logic               rm_fsm_err_first;
  logic               gmd_fsm_err_first;

  logic               feed_ready_second;
  logic [FIELD_W-1:0] cand_symbol_second;
  logic               cand_bit_second;
  logic               rm_busy_second;
  logic               gmd_busy_second;
  logic               pass_done_second;
  logic               level_done_second;
  logic               gmd_done_second;
  logic               gmd_fail_second;
  logic [ PASS_W-1:0] trial_pass_second;
  logic               rm_clk_req_second;
  logic               gmd_clk_req_second;
  logic               lockstep_err_second;
  logic               rm_fsm_err_second;
  logic               gmd_fsm_err_second;

  // Both pairs share the handshake inputs and see their own masked words
  igp_dec_pair #(
      .M          (M),
      .BUTTERFLIES(8),
      .VALUE_W    (VALUE_W),
      .MARGIN_BITS(MARGIN_BITS),
      .FIELD_W    (FIELD_W),
      .POLY       (POLY),
      .N          (N),
      .T          (T),
      .TRIALS     (TRIALS),
      .ERASE_STEP (ERASE_STEP),
      .INDEX_W    (INDEX_W),
      .FEED_INDEX_BITS(FEED_INDEX_BITS),
      .DELAY      (2)
  ) u_first (
      .i_rm_clk      (i_clk),
      .i_gmd_clk     (i_clk),
      .i_flag_clk    (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_clear),
      .i_feed_valid  (i_feed_valid),
      .i_feed_y      (i_feed_y_first),
      .i_feed_cls    (i_feed_cls_first),
      .i_feed_index  (i_feed_index),
      .o_feed_ready  (feed_ready_first),
      .i_gmd_start   (i_gmd_start),
      .i_cand_index  (i_cand_index),
      .i_cand_read   (i_cand_read),
      .o_cand_symbol (cand_symbol_first),
      .o_cand_bit    (cand_bit_first),
      .o_rm_busy     (rm_busy_first),
      .o_gmd_busy    (gmd_busy_first),
      .o_pass_done   (pass_done_first),
      .o_level_done  (level_done_first),
      .o_gmd_done    (gmd_done_first),
      .o_gmd_fail    (gmd_fail_first),
      .o_trial_pass  (trial_pass_first),
      .o_rm_clk_req  (rm_clk_req_first),
      .o_gmd_clk_req (gmd_clk_req_first),
      .o_lockstep_err(lockstep_err_first),
      .o_rm_fsm_err  (rm_fsm_err_first),
      .o_gmd_fsm_err (gmd_fsm_err_first)
  );

  igp_dec_pair #(
      .M          (M),
      .BUTTERFLIES(8),
      .VALUE_W    (VALUE_W),
      .MARGIN_BITS(MARGIN_BITS),
      .FIELD_W    (FIELD_W),
      .POLY       (POLY),
      .N          (N),
      .T          (T),
      .TRIALS     (TRIALS),
      .ERASE_STEP (ERASE_STEP),
      .INDEX_W    (INDEX_W),
      .FEED_INDEX_BITS(FEED_INDEX_BITS),
      .DELAY      (2)
  ) u_second (
      .i_rm_clk      (i_clk),
      .i_gmd_clk     (i_clk),
      .i_flag_clk    (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_clear),
      .i_feed_valid  (i_feed_valid),
      .i_feed_y      (i_feed_y_second),
      .i_feed_cls    (i_feed_cls_second),
      .i_feed_index  (i_feed_index),
      .o_feed_ready  (feed_ready_second),
      .i_gmd_start   (i_gmd_start),
      .i_cand_index  (i_cand_index),
      .i_cand_read   (i_cand_read),
      .o_cand_symbol (cand_symbol_second),
      .o_cand_bit    (cand_bit_second),
      .o_rm_busy     (rm_busy_second),
      .o_gmd_busy    (gmd_busy_second),
      .o_pass_done   (pass_done_second),
      .o_level_done  (level_done_second),
      .o_gmd_done    (gmd_done_second),
      .o_gmd_fail    (gmd_fail_second),
      .o_trial_pass  (trial_pass_second),
      .o_rm_clk_req  (rm_clk_req_second),
      .o_gmd_clk_req (gmd_clk_req_second),
      .o_lockstep_err(lockstep_err_second),
      .o_rm_fsm_err  (rm_fsm_err_second),
      .o_gmd_fsm_err (gmd_fsm_err_second)
  );

  // Start from a reset, after which reset is free
  logic reset_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  // Count the cycles since the last clear or reset, up to four
  logic [2:0] phase_r;
  logic       settled;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      phase_r <= 3'd0;
    end else if (phase_r < 3'd4) begin
      phase_r <= phase_r + 3'd1;
    end
  end

  assign settled = (phase_r == 3'd4);

  a_phase_range :
  assert property (@(posedge i_clk) !reset_seen_r || (phase_r <= 3'd4));

  // Keep the last feed and count the accepted transfers
  logic                      feed_wait_r;
  logic [        POINTS-1:0] feed_y_first_r;
  logic [CLASS_W*POINTS-1:0] feed_cls_first_r;
  logic [        POINTS-1:0] feed_y_second_r;
  logic [CLASS_W*POINTS-1:0] feed_cls_second_r;
  logic [FEED_INDEX_BITS-1:0] feed_index_r;
  logic [FEED_INDEX_BITS-1:0] transfers_r;

  always_ff @(posedge i_clk) begin
    feed_wait_r       <= i_rst_n && !i_clear && i_feed_valid && !feed_ready_first;
    feed_y_first_r    <= i_feed_y_first;
    feed_cls_first_r  <= i_feed_cls_first;
    feed_y_second_r   <= i_feed_y_second;
    feed_cls_second_r <= i_feed_cls_second;
    feed_index_r      <= i_feed_index;
    if (!i_rst_n || i_clear) begin
      transfers_r <= '0;
    end else if (i_feed_valid && feed_ready_first) begin
      transfers_r <= transfers_r + 1'b1;
    end
  end

  // Legal stimulus as in the lockstep proof: a feed is held until it is taken, its
  // index is the count of transfers since the clear, and nothing is fed or started in
  // the three cycles after a clear or reset
  always_comb begin
    if (!reset_seen_r) assume (!i_rst_n);
    if (reset_seen_r && i_rst_n && !i_clear && (phase_r < 3'd3)) begin
      assume (!i_feed_valid && !i_gmd_start);
    end
    if (reset_seen_r && i_rst_n && !i_clear && feed_wait_r) begin
      assume (i_feed_valid && (i_feed_index == feed_index_r) &&
              (i_feed_y_first == feed_y_first_r) && (i_feed_cls_first == feed_cls_first_r) &&
              (i_feed_y_second == feed_y_second_r) && (i_feed_cls_second == feed_cls_second_r));
    end
    if (LEGAL_INDEX && i_feed_valid) assume (i_feed_index == transfers_r);
  end

  // Take the lockstep lemmas of each pair, which the lockstep proof proves under the
  // same stimulus
  if (LEGAL_INDEX) begin : g_first
    `define LEMMA_PAIR u_first
    `define LEMMA_CHECK assume
    `include "pair_lemmas.svh"
    `undef LEMMA_PAIR
    `undef LEMMA_CHECK
  end

  if (LEGAL_INDEX) begin : g_second
    `define LEMMA_PAIR u_second
    `define LEMMA_CHECK assume
    `include "pair_lemmas.svh"
    `undef LEMMA_PAIR
    `undef LEMMA_CHECK
  end

  // Handshake and timing outputs match in every cycle
  a_feed_ready_equal :
  assert property (@(posedge i_clk) !reset_seen_r || (feed_ready_first == feed_ready_second));

  a_rm_busy_equal :
  assert property (@(posedge i_clk) !reset_seen_r || (rm_busy_first == rm_busy_second));

  a_gmd_busy_equal :
  assert property (@(posedge i_clk) !reset_seen_r || (gmd_busy_first == gmd_busy_second));

  a_pass_done_equal :
  assert property (@(posedge i_clk) !reset_seen_r || (pass_done_first == pass_done_second));

  a_level_done_equal :
  assert property (@(posedge i_clk) !reset_seen_r || (level_done_first == level_done_second));

  a_gmd_done_equal :
  assert property (@(posedge i_clk) !reset_seen_r || (gmd_done_first == gmd_done_second));

  a_rm_clk_req_equal :
  assert property (@(posedge i_clk) !reset_seen_r || (rm_clk_req_first == rm_clk_req_second));

  a_gmd_clk_req_equal :
  assert property (@(posedge i_clk) !reset_seen_r || (gmd_clk_req_first == gmd_clk_req_second));

  a_lockstep_err_equal :
  assert property (@(posedge i_clk) !reset_seen_r || (lockstep_err_first == lockstep_err_second));

  a_rm_fsm_err_equal :
  assert property (@(posedge i_clk) !reset_seen_r || (rm_fsm_err_first == rm_fsm_err_second));

  a_gmd_fsm_err_equal :
  assert property (@(posedge i_clk) !reset_seen_r || (gmd_fsm_err_first == gmd_fsm_err_second));

  // Control registers of copy A and of the pair match too
  `define SAME_REGISTER(NAME, PATH) \
    a_``NAME``_equal : assert property (@(posedge i_clk) \
        !reset_seen_r || (u_first.PATH == u_second.PATH));

  `SAME_REGISTER(rm_state, u_rm_a.u_state_flop.state_r)
  `SAME_REGISTER(rm_row, u_rm_a.row_r)
  `SAME_REGISTER(rm_stage, u_rm_a.stage_r)
  `SAME_REGISTER(rm_wait, u_rm_a.wait_r)
  `SAME_REGISTER(rm_feed_read, u_rm_a.feed_read_r)
  `SAME_REGISTER(rm_ping_read, u_rm_a.ping_read_r)
  `SAME_REGISTER(rm_pong_read, u_rm_a.pong_read_r)
  `SAME_REGISTER(rm_ping_write, u_rm_a.ping_write_r)
  `SAME_REGISTER(rm_pong_write, u_rm_a.pong_write_r)
  `SAME_REGISTER(rm_level, u_rm_a.level_r)
  `SAME_REGISTER(rm_part_valid, u_rm_a.part_valid_r)
  `SAME_REGISTER(rm_part_first, u_rm_a.part_first_r)
  `SAME_REGISTER(rm_part_last, u_rm_a.part_last_r)
  `SAME_REGISTER(rm_acc_done, u_rm_a.acc_done_r)
  `SAME_REGISTER(rm_corr_valid, u_rm_a.corr_valid_r)
  `SAME_REGISTER(top_row, u_rm_a.u_top_two.row_r)
  `SAME_REGISTER(top_in_valid, u_rm_a.u_top_two.in_valid_r)
  `SAME_REGISTER(top_in_first, u_rm_a.u_top_two.in_first_r)
  `SAME_REGISTER(top_in_last, u_rm_a.u_top_two.in_last_r)
  `SAME_REGISTER(top_group_valid, u_rm_a.u_top_two.group_valid_r)
  `SAME_REGISTER(top_group_first, u_rm_a.u_top_two.group_first_r)
  `SAME_REGISTER(top_group_last, u_rm_a.u_top_two.group_last_r)
  `SAME_REGISTER(top_run_done, u_rm_a.u_top_two.run_done_r)
  `SAME_REGISTER(top_sym_valid, u_rm_a.u_top_two.sym_valid_r)
  `SAME_REGISTER(gmd_state, u_gmd_a.u_state.state_r)
  `SAME_REGISTER(gmd_position, u_gmd_a.position_r)
  `SAME_REGISTER(gmd_trial, u_gmd_a.trial_r)
  `SAME_REGISTER(gmd_erase_count, u_gmd_a.erase_count_r)
  `SAME_REGISTER(gmd_level, u_gmd_a.level_r)
  `SAME_REGISTER(dec_state, u_gmd_a.u_dec.u_state.state_r)
  `SAME_REGISTER(dec_step, u_gmd_a.u_dec.step_r)
  `SAME_REGISTER(forney_valid, u_gmd_a.u_dec.u_forney.valid_r)
  `SAME_REGISTER(forney_valid_delay, u_gmd_a.u_dec.u_forney.valid_delay_r)
  `SAME_REGISTER(forney_out_valid, u_gmd_a.u_dec.u_forney.out_valid_r)
  `SAME_REGISTER(check_count, u_check_a.count_r)
  `SAME_REGISTER(feed_valid_delay, feed_valid_d_r)
  `SAME_REGISTER(feed_index_delay, feed_index_d_r)
  `SAME_REGISTER(level_a, level_a_r)
  `SAME_REGISTER(level_b, level_b_r)
  `SAME_REGISTER(pass_a, pass_a_r)
  `SAME_REGISTER(pass_b, pass_b_r)
  `SAME_REGISTER(start_delay, start_d_r)
  `SAME_REGISTER(cand_read_delay, cand_read_d_r)
  `SAME_REGISTER(rm_busy_delay, rm_busy_d_r)
  `SAME_REGISTER(gmd_busy_delay, gmd_busy_d_r)
  `SAME_REGISTER(flag, flag_q)
  `undef SAME_REGISTER

  // Reach a symbol that differs between the pairs at each level
  c_symbols_differ :
  cover property (@(posedge i_clk)
      reset_seen_r && u_first.sym_valid_b && (u_first.sym_b != u_second.sym_b));

  c_level2_differ :
  cover property (@(posedge i_clk)
      reset_seen_r && u_first.sym_valid_b && u_first.u_rm_b.level_r &&
      (u_first.margin_b != u_second.margin_b));

endmodule
