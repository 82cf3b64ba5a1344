// Masked Keccak and keystream cover points

module igp_cover_mask
  import igp_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_clear,
    input logic         i_drawing,
    input logic         i_warming,
    input logic         i_seed_done,
    input logic         i_ent_req,
    input logic         i_ent_ack,
    input logic         i_step,
    input logic         i_seeded
);

  localparam int unsigned LONG_WAIT = 64;
  localparam int unsigned WAIT_W = 8;

  // Take every point into flops of its own, which read the bound signals before the
  // edge updates them. Nothing is counted at the first edge, before the flops hold
  // defined values.
  logic armed_r = 1'b0;
  logic seed_done_r;
  logic clear_in_draw_r;
  logic clear_in_warm_r;
  logic step_seeded_r;
  logic long_wait_r;
  logic [WAIT_W-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    armed_r <= 1'b1;
    seed_done_r <= i_rst_n && i_seed_done;
    clear_in_draw_r <= i_rst_n && i_clear && i_drawing;
    clear_in_warm_r <= i_rst_n && i_clear && i_warming;
    step_seeded_r <= i_rst_n && i_step && i_seeded;
    long_wait_r <= i_rst_n && (wait_r == WAIT_W'(LONG_WAIT));
    if (!i_rst_n || !i_ent_req || i_ent_ack) begin
      wait_r <= '0;
    end else if (wait_r != '1) begin
      wait_r <= wait_r + 1'b1;
    end
  end

  c_seed_done :
  cover property (@(posedge i_clk) armed_r && seed_done_r);

  c_clear_in_draw :
  cover property (@(posedge i_clk) armed_r && clear_in_draw_r);

  c_clear_in_warm :
  cover property (@(posedge i_clk) armed_r && clear_in_warm_r);

  c_step_seeded :
  cover property (@(posedge i_clk) armed_r && step_seeded_r);

  c_ack_withheld :
  cover property (@(posedge i_clk) armed_r && long_wait_r);

endmodule
