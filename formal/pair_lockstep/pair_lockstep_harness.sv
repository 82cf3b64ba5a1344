// Decoder pair lockstep harness

module pair_lockstep_harness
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
    input logic [        (1<<M)-1:0] i_feed_y,
    input logic [CLASS_W*(1<<M)-1:0] i_feed_cls,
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

  logic               feed_ready;
  logic [FIELD_W-1:0] cand_symbol;
  logic               cand_bit;
  logic               rm_busy;
  logic               gmd_busy;
  logic               pass_done;
  logic               level_done;
  logic               gmd_done;
  logic               gmd_fail;
  logic [ PASS_W-1:0] trial_pass;
  logic               rm_clk_req;
  logic               gmd_clk_req;
  logic               lockstep_err;
  logic               rm_fsm_err;
  logic               gmd_fsm_err;

  // Run every side of the pair on one ungated clock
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
  ) u_pair (
      .i_rm_clk      (i_clk),
      .i_gmd_clk     (i_clk),
      .i_flag_clk    (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_clear),
      .i_feed_valid  (i_feed_valid),
      .i_feed_y      (i_feed_y),
      .i_feed_cls    (i_feed_cls),
      .i_feed_index  (i_feed_index),
      .o_feed_ready  (feed_ready),
      .i_gmd_start   (i_gmd_start),
      .i_cand_index  (i_cand_index),
      .i_cand_read   (i_cand_read),
      .o_cand_symbol (cand_symbol),
      .o_cand_bit    (cand_bit),
      .o_rm_busy     (rm_busy),
      .o_gmd_busy    (gmd_busy),
      .o_pass_done   (pass_done),
      .o_level_done  (level_done),
      .o_gmd_done    (gmd_done),
      .o_gmd_fail    (gmd_fail),
      .o_trial_pass  (trial_pass),
      .o_rm_clk_req  (rm_clk_req),
      .o_gmd_clk_req (gmd_clk_req),
      .o_lockstep_err(lockstep_err),
      .o_rm_fsm_err  (rm_fsm_err),
      .o_gmd_fsm_err (gmd_fsm_err)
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
  logic [        POINTS-1:0] feed_y_r;
  logic [CLASS_W*POINTS-1:0] feed_cls_r;
  logic [FEED_INDEX_BITS-1:0] feed_index_r;
  logic [FEED_INDEX_BITS-1:0] transfers_r;

  always_ff @(posedge i_clk) begin
    feed_wait_r  <= i_rst_n && !i_clear && i_feed_valid && !feed_ready;
    feed_y_r     <= i_feed_y;
    feed_cls_r   <= i_feed_cls;
    feed_index_r <= i_feed_index;
    if (!i_rst_n || i_clear) begin
      transfers_r <= '0;
    end else if (i_feed_valid && feed_ready) begin
      transfers_r <= transfers_r + 1'b1;
    end
  end

  // Legal stimulus: a feed is held until it is taken, its index is the count of
  // transfers since the clear, and nothing is fed or started in the three cycles after
  // a clear or reset
  always_comb begin
    if (!reset_seen_r) assume (!i_rst_n);
    if (reset_seen_r && i_rst_n && !i_clear && (phase_r < 3'd3)) begin
      assume (!i_feed_valid && !i_gmd_start);
    end
    if (reset_seen_r && i_rst_n && !i_clear && feed_wait_r) begin
      assume (i_feed_valid && (i_feed_y == feed_y_r) && (i_feed_cls == feed_cls_r) &&
              (i_feed_index == feed_index_r));
    end
    if (LEGAL_INDEX && i_feed_valid) assume (i_feed_index == transfers_r);
  end

  // With legal stimulus the lockstep flag never leaves its good value
  a_no_lockstep_error :
  assert property (@(posedge i_clk) !reset_seen_r || !lockstep_err);

  // Once set, the flag holds until reset
  logic lockstep_err_r;
  logic running_r = 1'b0;

  always_ff @(posedge i_clk) begin
    lockstep_err_r <= lockstep_err;
    running_r <= reset_seen_r && i_rst_n;
  end

  a_lockstep_sticky :
  assert property (@(posedge i_clk) !running_r || !lockstep_err_r || lockstep_err);

  // Prove the lockstep lemmas of the pair
  `define LEMMA_PAIR u_pair
  `define LEMMA_CHECK assert
  `include "pair_lemmas.svh"
  `undef LEMMA_PAIR
  `undef LEMMA_CHECK

  // Reach a symbol of copy B that passes the compare at each level, and a flag set by a
  // wrong index. A level-2 block comes soonest with a first index that the check flags.
  c_symbol_compared :
  cover property (@(posedge i_clk)
      reset_seen_r && u_pair.sym_valid_b && (u_pair.sym_b != '0) && !u_pair.outputs_differ &&
      !lockstep_err);

  c_level2_compared :
  cover property (@(posedge i_clk)
      reset_seen_r && u_pair.sym_valid_b && u_pair.u_rm_b.level_r && (u_pair.margin_b != '0) &&
      !u_pair.outputs_differ);

  c_index_error :
  cover property (@(posedge i_clk) reset_seen_r && lockstep_err);

endmodule

