// GMD sequencer two-copy timing harness

module ct_gmd
  import igp_pkg::*;
#(
    parameter int unsigned M = GF_M,
    parameter int unsigned POLY = GF_POLY,
    parameter int unsigned N = RS_N,
    parameter int unsigned T = RS_T,
    parameter int unsigned TRIALS = GMD_TRIALS,
    parameter int unsigned ERASE_STEP = GMD_ERASE_STEP,
    parameter int unsigned MARGIN_BITS = MARGIN_W,
    parameter int unsigned INDEX_W = SYM_INDEX_W
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_clear,
    input logic                   i_start,
    input logic                   i_sym_valid,
    input logic [          M-1:0] i_sym_a,
    input logic [MARGIN_BITS-1:0] i_margin_a,
    input logic [    INDEX_W-1:0] i_cand_index_a,
    input logic [          M-1:0] i_sym_b,
    input logic [MARGIN_BITS-1:0] i_margin_b,
    input logic [    INDEX_W-1:0] i_cand_index_b
);

  logic                        busy_a;
  logic                        level_done_a;
  logic                        done_a;
  logic                        fail_a;
  logic [GC_LEVELS*TRIALS-1:0] trial_pass_a;
  logic [               M-1:0] cand_symbol_a;
  logic                        cand_bit_a;
  logic                        fsm_err_a;
  logic                        busy_b;
  logic                        level_done_b;
  logic                        done_b;
  logic                        fail_b;
  logic [GC_LEVELS*TRIALS-1:0] trial_pass_b;
  logic [               M-1:0] cand_symbol_b;
  logic                        cand_bit_b;
  logic                        fsm_err_b;

  // Both copies share the control inputs and see their own data
  igp_gmd #(
      .M          (M),
      .POLY       (POLY),
      .N          (N),
      .T          (T),
      .TRIALS     (TRIALS),
      .ERASE_STEP (ERASE_STEP),
      .MARGIN_BITS(MARGIN_BITS),
      .INDEX_W    (INDEX_W)
  ) u_copy_a (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_start      (i_start),
      .o_busy       (busy_a),
      .i_sym_valid  (i_sym_valid),
      .i_sym        (i_sym_a),
      .i_margin     (i_margin_a),
      .o_level_done (level_done_a),
      .o_done       (done_a),
      .o_fail       (fail_a),
      .o_trial_pass (trial_pass_a),
      .i_cand_index (i_cand_index_a),
      .o_cand_symbol(cand_symbol_a),
      .o_cand_bit   (cand_bit_a),
      .o_fsm_err    (fsm_err_a)
  );

  igp_gmd #(
      .M          (M),
      .POLY       (POLY),
      .N          (N),
      .T          (T),
      .TRIALS     (TRIALS),
      .ERASE_STEP (ERASE_STEP),
      .MARGIN_BITS(MARGIN_BITS),
      .INDEX_W    (INDEX_W)
  ) u_copy_b (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_start      (i_start),
      .o_busy       (busy_b),
      .i_sym_valid  (i_sym_valid),
      .i_sym        (i_sym_b),
      .i_margin     (i_margin_b),
      .o_level_done (level_done_b),
      .o_done       (done_b),
      .o_fail       (fail_b),
      .o_trial_pass (trial_pass_b),
      .i_cand_index (i_cand_index_b),
      .o_cand_symbol(cand_symbol_b),
      .o_cand_bit   (cand_bit_b),
      .o_fsm_err    (fsm_err_b)
  );

  // Start from a reset. The copies power up in unknown states, so checks begin after it.
  logic reset_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge i_clk) reset_seen_r || !i_rst_n);

  // Count the symbols of each level's word, which must stop once all N are in
  logic [INDEX_W:0] received_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start || level_done_a) begin
      received_r <= '0;
    end else if (i_sym_valid && busy_a && (received_r < (INDEX_W + 1)'(N))) begin
      received_r <= received_r + 1'b1;
    end
  end

  m_symbols_in_word :
  assume property (@(posedge i_clk) !i_rst_n || !i_sym_valid || !busy_a || (received_r < (INDEX_W + 1)'(N)));

  // Handshake and timing outputs match in every cycle
  a_busy_equal :
  assert property (@(posedge i_clk) !reset_seen_r || (busy_a == busy_b));

  a_level_done_equal :
  assert property (@(posedge i_clk) !reset_seen_r || (level_done_a == level_done_b));

  a_done_equal :
  assert property (@(posedge i_clk) !reset_seen_r || (done_a == done_b));

  a_fsm_err_equal :
  assert property (@(posedge i_clk) !reset_seen_r || (fsm_err_a == fsm_err_b));

  // Control registers match too. These lemmas let the proof close in seconds instead of minutes.
  a_state_equal :
  assert property (@(posedge i_clk) !reset_seen_r || (u_copy_a.state_q == u_copy_b.state_q));

  a_position_equal :
  assert property (@(posedge i_clk) !reset_seen_r || (u_copy_a.position_r == u_copy_b.position_r));

  a_trial_equal :
  assert property (@(posedge i_clk) !reset_seen_r || (u_copy_a.trial_r == u_copy_b.trial_r));

  a_level_equal :
  assert property (@(posedge i_clk) !reset_seen_r || (u_copy_a.level_r == u_copy_b.level_r));

  a_erase_count_equal :
  assert property (@(posedge i_clk)
      !reset_seen_r || (u_copy_a.erase_count_r == u_copy_b.erase_count_r));

  a_decoder_state_equal :
  assert property (@(posedge i_clk)
      !reset_seen_r || (u_copy_a.u_dec.state_q == u_copy_b.u_dec.state_q));

  a_decoder_step_equal :
  assert property (@(posedge i_clk)
      !reset_seen_r || (u_copy_a.u_dec.step_r == u_copy_b.u_dec.step_r));

  // The symbol count follows the received position
  a_received_position :
  assert property (@(posedge i_clk)
      !reset_seen_r || (received_r == (INDEX_W + 1)'(u_copy_a.position_r)));

  // Reach a trial result that differs between the copies at each level, and the end of
  // each level
  c_trial_differs :
  cover property (@(posedge i_clk)
      reset_seen_r && u_copy_a.dec_done && !u_copy_a.level_r &&
      (u_copy_a.trial_pass != u_copy_b.trial_pass));

  c_level2_trial_differs :
  cover property (@(posedge i_clk)
      reset_seen_r && u_copy_a.dec_done && u_copy_a.level_r &&
      (u_copy_a.trial_pass != u_copy_b.trial_pass));

  c_level_done :
  cover property (@(posedge i_clk) reset_seen_r && level_done_a);

  c_done :
  cover property (@(posedge i_clk) reset_seen_r && done_a);

endmodule
