// Decoder pair cover points

module igp_cover_pair (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_index_error,
    input logic i_held_by_reads
);

  // Take every point into flops of its own, which read the bound signals before the
  // edge updates them. Nothing is counted at the first edge, before the flops hold
  // defined values.
  logic armed_r = 1'b0;
  logic index_error_r;
  logic index_error_new_r;
  logic held_by_reads_r;

  always_ff @(posedge i_clk) begin
    armed_r <= 1'b1;
    index_error_r <= i_rst_n && i_index_error;
    index_error_new_r <= i_rst_n && i_index_error && !index_error_r;
    held_by_reads_r <= i_rst_n && i_held_by_reads;
  end

  // The fault tests switch assertions off with $assertoff, which in Verilator 5.052
  // stops every cover property of the model, so these points are covergroups
  covergroup pair_cg @(posedge i_clk);
    index_error: coverpoint index_error_new_r iff (armed_r) {bins set = {1'b1};}
    clock_held_by_reads: coverpoint held_by_reads_r iff (armed_r) {bins held = {1'b1};}
  endgroup

  pair_cg pair_points = new();

endmodule
