// GMD cover points

module igp_cover_gmd #(
    parameter int unsigned T = 6,
    parameter int unsigned TRIALS = 4
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_trial_done,
    input logic       i_trial_pass,
    input logic       i_first_pass,
    input logic [1:0] i_trial,
    input logic [7:0] i_length,
    input logic [7:0] i_erasures
);

  // Sample only the shipped configuration, four trials over t = 6
  localparam bit SHIPPED = (T == 6) && (TRIALS == 4);

  logic at_limit;

  // The decoder's own degree L equals tau + delta on a correct decode
  assign at_limit = ({i_length, 1'b0} - {1'b0, i_erasures}) == 9'(2 * T);

  // Take every point into flops of its own, which read the bound signals before the
  // edge updates them. Nothing is counted at the first edge, before the flops hold
  // defined values.
  logic armed_r = 1'b0;
  logic first_pass_r;
  logic pass_r;
  logic [1:0] trial_r;
  logic at_limit_r;

  always_ff @(posedge i_clk) begin
    armed_r <= 1'b1;
    first_pass_r <= SHIPPED && i_rst_n && i_trial_done && i_first_pass;
    pass_r <= SHIPPED && i_rst_n && i_trial_done && i_trial_pass;
    trial_r <= i_trial;
    at_limit_r <= at_limit;
  end

  covergroup gmd_first_pass_cg @(posedge i_clk);
    first_pass: coverpoint trial_r iff (armed_r && first_pass_r) {
      bins trial[] = {[0 : 3]};
    }
  endgroup

  covergroup gmd_limit_cg @(posedge i_clk);
    trial: coverpoint trial_r iff (armed_r && pass_r) {
      bins trial[] = {[0 : 3]};
    }
    limit: coverpoint at_limit_r iff (armed_r && pass_r) {
      bins exactly_12 = {1'b1};
    }
    trial_at_limit: cross trial, limit;
  endgroup

  gmd_first_pass_cg first_pass_cg = new();
  gmd_limit_cg limit_cg = new();

endmodule
