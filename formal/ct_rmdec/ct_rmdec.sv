// RM decoder two-copy timing harness

module ct_rmdec
  import igp_pkg::*;
#(
    parameter int unsigned M = RM_M,
    parameter int unsigned BUTTERFLIES = 8,
    parameter int unsigned VALUE_W = M + 4,
    parameter int unsigned MARGIN_BITS = M + 3
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_clear,
    input logic                i_level,
    input logic                i_feed_valid,
    input logic [  (1<<M)-1:0] i_feed_y_a,
    input logic [2*(1<<M)-1:0] i_feed_cls_a,
    input logic [       M-1:0] i_feed_sym_a,
    input logic [  (1<<M)-1:0] i_feed_y_b,
    input logic [2*(1<<M)-1:0] i_feed_cls_b,
    input logic [       M-1:0] i_feed_sym_b
);

  logic                   busy_a;
  logic                   feed_ready_a;
  logic                   sym_valid_a;
  logic [          M-1:0] sym_a;
  logic [MARGIN_BITS-1:0] margin_a;
  logic                   fsm_err_a;
  logic                   busy_b;
  logic                   feed_ready_b;
  logic                   sym_valid_b;
  logic [          M-1:0] sym_b;
  logic [MARGIN_BITS-1:0] margin_b;
  logic                   fsm_err_b;

  // Both copies share the control inputs and see their own data
  igp_rm_dec #(
      .M          (M),
      .BUTTERFLIES(BUTTERFLIES),
      .VALUE_W    (VALUE_W),
      .MARGIN_BITS(MARGIN_BITS)
  ) u_copy_a (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_clear),
      .i_level     (i_level),
      .o_busy      (busy_a),
      .i_feed_valid(i_feed_valid),
      .i_feed_y    (i_feed_y_a),
      .i_feed_cls  (i_feed_cls_a),
      .i_feed_sym  (i_feed_sym_a),
      .o_feed_ready(feed_ready_a),
      .o_sym_valid (sym_valid_a),
      .o_sym       (sym_a),
      .o_margin    (margin_a),
      .o_fsm_err   (fsm_err_a)
  );

  igp_rm_dec #(
      .M          (M),
      .BUTTERFLIES(BUTTERFLIES),
      .VALUE_W    (VALUE_W),
      .MARGIN_BITS(MARGIN_BITS)
  ) u_copy_b (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_clear),
      .i_level     (i_level),
      .o_busy      (busy_b),
      .i_feed_valid(i_feed_valid),
      .i_feed_y    (i_feed_y_b),
      .i_feed_cls  (i_feed_cls_b),
      .i_feed_sym  (i_feed_sym_b),
      .o_feed_ready(feed_ready_b),
      .o_sym_valid (sym_valid_b),
      .o_sym       (sym_b),
      .o_margin    (margin_b),
      .o_fsm_err   (fsm_err_b)
  );

  // Start from a reset. The copies power up in unknown states, so checks begin after it.
  logic reset_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge i_clk) reset_seen_r || !i_rst_n);

  // Keep the level while a block is in flight, as the decoder's own rule asks
  m_level_held :
  assume property (@(posedge i_clk)
      !i_rst_n || i_clear || !busy_a || (i_level == u_copy_a.level_r));

  // Handshake and timing outputs match in every cycle
  a_busy_equal :
  assert property (@(posedge i_clk) !reset_seen_r || (busy_a == busy_b));

  a_feed_ready_equal :
  assert property (@(posedge i_clk) !reset_seen_r || (feed_ready_a == feed_ready_b));

  a_sym_valid_equal :
  assert property (@(posedge i_clk) !reset_seen_r || (sym_valid_a == sym_valid_b));

  a_fsm_err_equal :
  assert property (@(posedge i_clk) !reset_seen_r || (fsm_err_a == fsm_err_b));

  // The decoder's schedule assertions sit in a block the formal reader refuses, so
  // copy A's schedule is restated here in the same terms, for both levels
  localparam int unsigned ROWS = (1 << M) / (2 * BUTTERFLIES);
  localparam int unsigned WAIT_CYCLES = (M - 1) * ROWS;
  localparam int unsigned HOLD_CYCLES = WAIT_CYCLES + ROWS - 1;
  localparam int unsigned LATENCY = 1 + WAIT_CYCLES + M * ROWS + 3;
  localparam int unsigned LEVEL2_LATENCY = ROWS + 3;
  // One more bit than the level-2 hold needs, so the slice is never empty
  localparam int unsigned LEVEL2_W = ROWS + 3;

  logic [LATENCY-1:0] accept_history_r;
  logic [LEVEL2_W-1:0] level2_history_r;
  logic accept;
  logic [LEVEL2_W:0] level2_hold_mask;

  assign accept = i_feed_valid && feed_ready_a;
  assign level2_hold_mask = ((LEVEL2_W + 1)'(1) << (ROWS - 1)) - 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      accept_history_r <= '0;
      level2_history_r <= '0;
    end else begin
      accept_history_r <= {accept_history_r[LATENCY-2:0], accept && !i_level};
      level2_history_r <= {level2_history_r[LEVEL2_W-2:0], accept && i_level};
    end
  end

  a_fixed_latency :
  assert property (@(posedge i_clk)
      !reset_seen_r ||
      (sym_valid_a == (accept_history_r[LATENCY-1] || level2_history_r[LEVEL2_LATENCY-1])));

  a_feed_ready_schedule :
  assert property (@(posedge i_clk)
      !reset_seen_r || (feed_ready_a == ((accept_history_r[HOLD_CYCLES-1:0] == '0) &&
      ((level2_history_r & level2_hold_mask[LEVEL2_W-1:0]) == '0))));

  a_busy_schedule :
  assert property (@(posedge i_clk)
      !reset_seen_r ||
      (busy_a == ((accept_history_r != '0) || (level2_history_r[LEVEL2_LATENCY-1:0] != '0))));

  // Reach symbols that differ between the copies at each level, and a block leaving as
  // the next arrives
  c_symbols_differ :
  cover property (@(posedge i_clk)
      reset_seen_r && sym_valid_a && !u_copy_a.level_r && (sym_a != sym_b));

  c_level2_differs :
  cover property (@(posedge i_clk)
      reset_seen_r && sym_valid_a && u_copy_a.level_r && (sym_a != sym_b) && (margin_a != margin_b));

  c_back_to_back :
  cover property (@(posedge i_clk) reset_seen_r && sym_valid_a && accept && !i_level);

  c_level2_back_to_back :
  cover property (@(posedge i_clk) reset_seen_r && sym_valid_a && accept && i_level);

endmodule
