// RS decoder two-copy timing harness

module ct_rsdec
  import igp_pkg::*;
#(
    parameter int unsigned M = GF_M,
    parameter int unsigned POLY = GF_POLY,
    parameter int unsigned N = RS_N,
    parameter int unsigned T = RS_T,
    parameter int unsigned INDEX_W = SYM_INDEX_W,
    localparam int unsigned NSYM = 2 * T,
    localparam int unsigned ERASE_W = $clog2(NSYM + 1)
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic                            i_clear,
    input logic                            i_start,
    input logic [   NSYM-1:0][      M-1:0] i_syndromes_a,
    input logic [   NSYM-1:0][INDEX_W-1:0] i_erasures_a,
    input logic [ERASE_W-1:0]              i_erasure_count_a,
    input logic [      M-1:0]              i_rx_sym_a,
    input logic [   NSYM-1:0][      M-1:0] i_syndromes_b,
    input logic [   NSYM-1:0][INDEX_W-1:0] i_erasures_b,
    input logic [ERASE_W-1:0]              i_erasure_count_b,
    input logic [      M-1:0]              i_rx_sym_b
);

  logic         busy_a;
  logic         cand_valid_a;
  logic [M-1:0] cand_sym_a;
  logic         done_a;
  logic         pass_a;
  logic         binary_a;
  logic         fsm_err_a;
  logic         busy_b;
  logic         cand_valid_b;
  logic [M-1:0] cand_sym_b;
  logic         done_b;
  logic         pass_b;
  logic         binary_b;
  logic         fsm_err_b;

  // Both copies share the control inputs and see their own data
  igp_rs_dec #(
      .M      (M),
      .POLY   (POLY),
      .N      (N),
      .T      (T),
      .INDEX_W(INDEX_W)
  ) u_copy_a (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_clear),
      .i_start        (i_start),
      .i_syndromes    (i_syndromes_a),
      .i_erasures     (i_erasures_a),
      .i_erasure_count(i_erasure_count_a),
      .o_busy         (busy_a),
      .o_cand_valid   (cand_valid_a),
      .i_rx_sym       (i_rx_sym_a),
      .o_cand_sym     (cand_sym_a),
      .o_done         (done_a),
      .o_pass         (pass_a),
      .o_binary       (binary_a),
      .o_fsm_err      (fsm_err_a)
  );

  igp_rs_dec #(
      .M      (M),
      .POLY   (POLY),
      .N      (N),
      .T      (T),
      .INDEX_W(INDEX_W)
  ) u_copy_b (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_clear),
      .i_start        (i_start),
      .i_syndromes    (i_syndromes_b),
      .i_erasures     (i_erasures_b),
      .i_erasure_count(i_erasure_count_b),
      .o_busy         (busy_b),
      .o_cand_valid   (cand_valid_b),
      .i_rx_sym       (i_rx_sym_b),
      .o_cand_sym     (cand_sym_b),
      .o_done         (done_b),
      .o_pass         (pass_b),
      .o_binary       (binary_b),
      .o_fsm_err      (fsm_err_b)
  );

  // Start from a reset. The copies power up in unknown states, so checks begin after it.
  logic reset_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge i_clk) reset_seen_r || !i_rst_n);

  // Keep to the decoder's input rules
  m_start_idle :
  assume property (@(posedge i_clk) !i_rst_n || i_clear || !i_start || !busy_a);

  m_erasure_count_a :
  assume property (@(posedge i_clk) !i_start || (i_erasure_count_a <= ERASE_W'(NSYM)));

  m_erasure_count_b :
  assume property (@(posedge i_clk) !i_start || (i_erasure_count_b <= ERASE_W'(NSYM)));

  // Handshake and timing outputs match in every cycle
  a_busy_equal :
  assert property (@(posedge i_clk) !reset_seen_r || (busy_a == busy_b));

  a_cand_valid_equal :
  assert property (@(posedge i_clk) !reset_seen_r || (cand_valid_a == cand_valid_b));

  a_done_equal :
  assert property (@(posedge i_clk) !reset_seen_r || (done_a == done_b));

  a_fsm_err_equal :
  assert property (@(posedge i_clk) !reset_seen_r || (fsm_err_a == fsm_err_b));

  // Reach results that differ between the copies, and a codeword that only one copy
  // finds binary
  c_pass_differs :
  cover property (@(posedge i_clk) reset_seen_r && done_a && pass_a && !pass_b);

  c_binary_differs :
  cover property (@(posedge i_clk) reset_seen_r && pass_a && pass_b && binary_a && !binary_b);

endmodule
