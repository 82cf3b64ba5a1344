// Public-key engine cover points

module igp_cover_pka
  import igp_pkg::*;
(
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input logic                                   i_start,
    input pka_step_e                              i_step,
    input logic                                   i_clear,
    input logic                                   i_zeroize,
    input logic                                   i_done,
    input unit_status_e                           i_status,
    input logic         [NUM_PKA_CHECKS-1:0][1:0] i_codes,
    input logic                                   i_ent_req,
    input logic                                   i_ent_ack
);

  localparam int unsigned WITHHELD_CYCLES = 64;
  localparam int unsigned WAIT_W = $clog2(WITHHELD_CYCLES + 1);

  // Take every point into flops of its own, which read the bound signals before the
  // edge updates them. Nothing is counted at the first edge, before the flops hold
  // defined values. The module follows the engine's step from its start pulse to its
  // done itself.
  logic armed_r = 1'b0;
  logic rst_n_r;
  logic run_r;
  logic draw_r;
  logic run_done_r;
  unit_status_e status_r;
  logic [NUM_PKA_CHECKS-1:0][1:0] codes_r;
  logic zeroize_in_run_r;
  logic reset_in_run_r;
  logic [WAIT_W-1:0] wait_r;
  logic withheld_r;

  always_ff @(posedge i_clk) begin
    armed_r <= 1'b1;
    rst_n_r <= i_rst_n;
    if (!i_rst_n || i_clear || i_zeroize) begin
      run_r  <= 1'b0;
      draw_r <= 1'b0;
    end else if (i_start) begin
      run_r  <= (i_step == PKA_RUN);
      draw_r <= (i_step == PKA_DRAW);
    end else if (i_done) begin
      run_r  <= 1'b0;
      draw_r <= 1'b0;
    end
    run_done_r <= i_rst_n && run_r && i_done;
    status_r <= i_status;
    codes_r <= i_codes;
    zeroize_in_run_r <= i_rst_n && run_r && i_zeroize;
    reset_in_run_r <= !i_rst_n && rst_n_r && run_r;
    if (!i_rst_n || !draw_r || !i_ent_req || i_ent_ack) begin
      wait_r <= '0;
    end else if (wait_r != WAIT_W'(WITHHELD_CYCLES)) begin
      wait_r <= wait_r + 1'b1;
    end
    withheld_r <= i_rst_n && (wait_r == WAIT_W'(WITHHELD_CYCLES - 1)) && draw_r && i_ent_req &&
        !i_ent_ack;
  end

  // The status and every check code at the done of the run step. Only the engine's
  // unit test reaches UNIT_RETRY, with chosen d, k and e. Both groups sample at the
  // falling edge, in the middle of the cycle in which their flops hold the point,
  // because Verilator 5.052 samples a rising-edge group before or after the flops'
  // update depending on the rest of the model, and missed every one-cycle run done
  // of the top level that way.
  covergroup pka_run_cg @(negedge i_clk);
    status: coverpoint status_r iff (armed_r && run_done_r) {
      bins ok = {UNIT_OK};
      bins retry = {UNIT_RETRY};
    }
    check_d: coverpoint codes_r[CK_D] iff (armed_r && run_done_r) {bins bad = {CODE_BAD};}
    check_k: coverpoint codes_r[CK_K] iff (armed_r && run_done_r) {bins bad = {CODE_BAD};}
    check_scalar: coverpoint codes_r[CK_SCALAR] iff (armed_r && run_done_r) {bins bad = {CODE_BAD};}
    check_base: coverpoint codes_r[CK_BASE] iff (armed_r && run_done_r) {bins bad = {CODE_BAD};}
    check_curve: coverpoint codes_r[CK_CURVE] iff (armed_r && run_done_r) {bins bad = {CODE_BAD};}
    check_z: coverpoint codes_r[CK_Z] iff (armed_r && run_done_r) {bins bad = {CODE_BAD};}
    check_ladder: coverpoint codes_r[CK_LADDER] iff (armed_r && run_done_r) {bins bad = {CODE_BAD};}
    check_s: coverpoint codes_r[CK_S] iff (armed_r && run_done_r) {bins bad = {CODE_BAD};}
    check_out: coverpoint codes_r[CK_OUT] iff (armed_r && run_done_r) {bins bad = {CODE_BAD};}
  endgroup

  // A zeroize and a reset end the run step, and the engine's draw waits 64 cycles for
  // an acknowledge
  covergroup pka_abort_cg @(negedge i_clk);
    zeroize: coverpoint zeroize_in_run_r iff (armed_r) {bins in_run = {1'b1};}
    reset: coverpoint reset_in_run_r iff (armed_r) {bins in_run = {1'b1};}
    withheld: coverpoint withheld_r iff (armed_r) {bins in_draw = {1'b1};}
  endgroup

  pka_run_cg   pka_run_points = new();
  pka_abort_cg pka_abort_points = new();

endmodule
