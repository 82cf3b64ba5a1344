// Seed draw and response clear cover points

module igp_cover_seed
  import igp_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [2:0] i_seed_state,
    input logic       i_zeroize,
    input logic       i_fallback_clear
);

  // Take every point into flops of its own, which read the bound signals before the
  // edge updates them. Nothing is counted at the first edge, before the flops hold
  // defined values.
  logic armed_r = 1'b0;
  logic [2:0] seed_state_r;
  logic zeroize_in_seed_r;
  logic fallback_clear_r;

  always_ff @(posedge i_clk) begin
    armed_r <= 1'b1;
    seed_state_r <= i_rst_n ? i_seed_state : '0;
    zeroize_in_seed_r <= i_rst_n && i_zeroize && (i_seed_state != '0);
    fallback_clear_r <= i_rst_n && i_fallback_clear;
  end

  // Keystream seed draw of each command
  c_enroll_seed :
  cover property (@(posedge i_clk) armed_r && seed_state_r[0]);

  c_reconstruct_seed :
  cover property (@(posedge i_clk) armed_r && seed_state_r[1]);

  c_derive_seed :
  cover property (@(posedge i_clk) armed_r && seed_state_r[2]);

  c_zeroize_in_seed :
  cover property (@(posedge i_clk) armed_r && zeroize_in_seed_r);

  // Response clear at the rebuild's count, without its done. The top-level test that
  // stops the done calls $assertoff, which in Verilator stops every cover property of
  // the model, so this point is a covergroup
  covergroup fallback_clear_cg @(posedge i_clk);
    fallback: coverpoint fallback_clear_r iff (armed_r) {bins without_done = {1'b1};}
  endgroup

  fallback_clear_cg fallback_clear_points = new();

endmodule
