// GMD cover points

module igp_cover_gmd #(
    parameter int unsigned T = 4,
    parameter int unsigned TRIALS = 5
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_start,
    input logic                  i_level_done,
    input logic                  i_done,
    input logic                  i_fail,
    input logic [2*TRIALS-1:0]   i_trial_pass,
    input logic                  i_trial_done,
    input logic                  i_trial_pass_now,
    input logic [2:0]            i_trial,
    input logic [7:0]            i_length,
    input logic [7:0]            i_erasures
);

  // Sample only the shipped configuration, five trials a level over t = 4
  localparam bit SHIPPED = (T == 4) && (TRIALS == 5);
  localparam int unsigned NO_PASS = TRIALS;

  logic at_limit;

  // The decoder's own degree L equals tau + delta on a correct decode
  assign at_limit = ({i_length, 1'b0} - {1'b0, i_erasures}) == 9'(2 * T);

  // Lowest passing trial of one level's flags, TRIALS when none passed
  function automatic logic [2:0] first_pass(logic [TRIALS-1:0] passed);
    for (int unsigned t = 0; t < TRIALS; t++) if (passed[t]) return 3'(t);
    return 3'(NO_PASS);
  endfunction

  // Take every point into flops of its own, which read the bound signals before the
  // edge updates them. Nothing is counted at the first edge, before the flops hold
  // defined values. The level follows the ports: level 2 from the level-1 done to the
  // next start.
  logic armed_r = 1'b0;
  logic level2_r;
  logic level_done_r;
  logic done_r;
  logic fail_r;
  logic [2:0] first1_r;
  logic [2:0] first2_r;
  logic pass_r;
  logic [2:0] trial_r;
  logic at_limit_r;
  logic level_r;

  always_ff @(posedge i_clk) begin
    armed_r <= 1'b1;
    if (!i_rst_n || i_start) level2_r <= 1'b0;
    else if (i_level_done) level2_r <= 1'b1;
    level_done_r <= SHIPPED && i_rst_n && i_level_done;
    done_r <= SHIPPED && i_rst_n && i_done;
    fail_r <= i_fail;
    first1_r <= first_pass(i_trial_pass[TRIALS-1:0]);
    first2_r <= first_pass(i_trial_pass[2*TRIALS-1:TRIALS]);
    pass_r <= SHIPPED && i_rst_n && i_trial_done && i_trial_pass_now;
    trial_r <= i_trial;
    at_limit_r <= at_limit;
    level_r <= level2_r;
  end

  covergroup gmd_level1_cg @(posedge i_clk);
    first_pass: coverpoint first1_r iff (armed_r && level_done_r) {
      bins trial[] = {[0 : TRIALS - 1]};
    }
  endgroup

  covergroup gmd_level2_cg @(posedge i_clk);
    first_pass: coverpoint first2_r iff (armed_r && done_r && !fail_r) {
      bins trial[] = {[0 : TRIALS - 1]};
    }
    decode_failed: coverpoint fail_r iff (armed_r && done_r) {
      bins err_decode = {1'b1};
    }
  endgroup

  covergroup gmd_limit_cg @(posedge i_clk);
    level: coverpoint level_r iff (armed_r && pass_r) {
      bins level1 = {1'b0};
      bins level2 = {1'b1};
    }
    trial: coverpoint trial_r iff (armed_r && pass_r) {
      bins trial[] = {[0 : TRIALS - 1]};
    }
    limit: coverpoint at_limit_r iff (armed_r && pass_r) {
      bins exactly_8 = {1'b1};
    }
    trial_at_limit: cross level, trial, limit;
  endgroup

  gmd_level1_cg level1_cg = new();
  gmd_level2_cg level2_cg = new();
  gmd_limit_cg limit_cg = new();

endmodule
