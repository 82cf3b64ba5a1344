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

  covergroup gmd_first_pass_cg @(posedge i_clk);
    first_pass: coverpoint i_trial iff (SHIPPED && i_rst_n && i_trial_done && i_first_pass) {
      bins trial[] = {[0 : 3]};
    }
  endgroup

  covergroup gmd_limit_cg @(posedge i_clk);
    trial: coverpoint i_trial iff (SHIPPED && i_rst_n && i_trial_done && i_trial_pass) {
      bins trial[] = {[0 : 3]};
    }
    limit: coverpoint at_limit iff (SHIPPED && i_rst_n && i_trial_done && i_trial_pass) {
      bins exactly_12 = {1'b1};
    }
    trial_at_limit: cross trial, limit;
  endgroup

  gmd_first_pass_cg first_pass_cg = new();
  gmd_limit_cg limit_cg = new();

endmodule
