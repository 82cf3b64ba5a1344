// Timed window cover points

module igp_cover_window
  import igp_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_window_err,
    input logic       i_in_window,
    input logic       i_window_end,
    input logic       i_check_step,
    input logic [1:0] i_tag_code,
    input logic [1:0] i_schedule_code,
    input logic [1:0] i_fault_code
);

  // Take every point into flops of its own, which read the bound signals before the
  // edge updates them. Nothing is counted at the first edge, before the flops hold
  // defined values.
  logic armed_r = 1'b0;
  logic lockstep_r;
  logic lockstep_new_r;
  logic in_window_r;
  logic post_r;
  logic forced_r;
  logic [1:0] tag_code_r;
  logic [1:0] schedule_code_r;
  logic [1:0] fault_code_r;

  always_ff @(posedge i_clk) begin
    armed_r <= 1'b1;
    lockstep_r <= i_rst_n && i_window_err;
    lockstep_new_r <= i_rst_n && i_window_err && !lockstep_r;
    in_window_r <= i_in_window;
    post_r <= i_rst_n && i_window_end;
    forced_r <= i_rst_n && i_window_end && !i_check_step;
    tag_code_r <= i_tag_code;
    schedule_code_r <= i_schedule_code;
    fault_code_r <= i_fault_code;
  end

  // The fault tests switch assertions off with $assertoff, which in Verilator 5.052
  // stops every cover property of the model, so these points are covergroups
  covergroup lockstep_cg @(posedge i_clk);
    window: coverpoint in_window_r iff (armed_r && lockstep_new_r) {
      bins outside = {1'b0};
      bins in_window = {1'b1};
    }
  endgroup

  // The end count reached outside stage 4 closes the window by itself
  covergroup forced_close_cg @(posedge i_clk);
    forced: coverpoint forced_r iff (armed_r) {bins outside_check = {1'b1};}
  endgroup

  // Decision codes that the post at the end count sees
  covergroup code_cg @(posedge i_clk);
    tag: coverpoint tag_code_r iff (armed_r && post_r) {
      bins bad = {CODE_BAD};
      bins invalid = {2'b00, 2'b11};
    }
    schedule: coverpoint schedule_code_r iff (armed_r && post_r) {
      bins bad = {CODE_BAD};
      bins invalid = {2'b00, 2'b11};
    }
    fault: coverpoint fault_code_r iff (armed_r && post_r) {
      bins bad = {CODE_BAD};
      bins invalid = {2'b00, 2'b11};
    }
  endgroup

  lockstep_cg lockstep_points = new();
  forced_close_cg forced_close_points = new();
  code_cg code_points = new();

endmodule
