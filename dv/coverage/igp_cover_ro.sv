// Ring-oscillator front end cover points

module igp_cover_ro
  import igp_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_class_write,
    input logic [    CLASS_W-1:0] i_class,
    input logic                   i_tie_take,
    input logic [ PUF_WORD_W-1:0] i_ties,
    input logic [ PUF_WORD_W-1:0] i_tie_word,
    input logic                   i_count_valid,
    input logic [  RO_DATA_W-1:0] i_count,
    input logic [  RO_GATE_W-1:0] i_shift,
    input logic [RO_WINDOW_W-1:0] i_window_min,
    input logic [RO_WINDOW_W-1:0] i_window_max
);

  localparam logic [RO_COUNT_W-1:0] COUNT_FULL = '1;

  logic [1:0][RO_COUNT_W-1:0] counts;
  logic [1:0] saturated;
  logic [1:0] below;
  logic [1:0] above;
  int unsigned gate;

  // Window rule on both counts of a pair, c x 2^16 against the field x 2^e
  assign counts = i_count;
  assign gate = RO_FRAC_W - int'(i_shift);

  always_comb begin
    for (int unsigned i = 0; i < 2; i++) begin
      longint unsigned scaled;
      scaled = longint'(counts[i]) << RO_FRAC_W;
      saturated[i] = (counts[i] == COUNT_FULL);
      below[i] = scaled < (longint'(i_window_min) << gate);
      above[i] = !saturated[i] && (scaled > (longint'(i_window_max) << gate));
    end
  end

  // Take every point into flops of its own, which read the bound signals before the
  // edge updates them. A cover property alone is sampled by Verilator 5.052 partly
  // after the update and partly before, which can mix two cycles.
  logic armed_r = 1'b0;
  logic class_write_r;
  logic [CLASS_W-1:0] class_r;
  logic tie_one_r;
  logic tie_zero_r;
  logic below_r;
  logic above_r;
  logic saturated_r;

  // Count nothing at the first edge, before the flops hold defined values
  always_ff @(posedge i_clk) begin
    armed_r <= 1'b1;
    class_write_r <= i_rst_n && i_class_write;
    class_r <= i_class;
    tie_one_r <= i_rst_n && i_tie_take && ((i_ties & i_tie_word) != '0);
    tie_zero_r <= i_rst_n && i_tie_take && ((i_ties & ~i_tie_word) != '0);
    below_r <= i_rst_n && i_count_valid && (below != '0);
    above_r <= i_rst_n && i_count_valid && (above != '0);
    saturated_r <= i_rst_n && i_count_valid && (saturated != '0);
  end

  // Classes of the finished sums. Only an enroll forms sums.
  covergroup class_cg @(posedge i_clk);
    bit_class: coverpoint class_r iff (armed_r && class_write_r) {
      bins class0 = {2'd0};
      bins class1 = {2'd1};
      bins class2 = {2'd2};
      bins class3 = {2'd3};
    }
  endgroup

  class_cg class_points = new();

  // Tied bits taking each value of the tie word
  c_ro_tie_one :
  cover property (@(posedge i_clk) armed_r && tie_one_r);

  c_ro_tie_zero :
  cover property (@(posedge i_clk) armed_r && tie_zero_r);

  // Counts outside the window
  c_ro_count_below :
  cover property (@(posedge i_clk) armed_r && below_r);

  c_ro_count_above :
  cover property (@(posedge i_clk) armed_r && above_r);

  c_ro_count_saturated :
  cover property (@(posedge i_clk) armed_r && saturated_r);

endmodule
