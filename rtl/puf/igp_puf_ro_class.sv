// Ring-oscillator bit class

module igp_puf_ro_class
  import igp_pkg::*;
(
    input  logic [   RO_SUM_W-1:0] i_sum,
    input  logic [  RO_GATE_W-1:0] i_shift,
    input  logic [RO_THRESH_W-1:0] i_t1,
    input  logic [RO_THRESH_W-1:0] i_t2,
    input  logic [RO_THRESH_W-1:0] i_t3,
    output logic                   o_positive,
    output logic                   o_tie,
    output logic [    CLASS_W-1:0] o_class
);

  localparam int unsigned SCALED_W = RO_SUM_W + RO_FRAC_W - RO_GATE_MIN;

  logic [RO_SUM_W-1:0] magnitude;
  logic [SCALED_W-1:0] scaled;
  logic above_t1;
  logic above_t2;
  logic above_t3;

  // Take the magnitude. Sixteen 17-bit differences never reach the most negative
  // sum, and its magnitude would still fit as an unsigned number.
  assign magnitude = i_sum[RO_SUM_W-1] ? -i_sum : i_sum;

  // Scale to counts per gate cycle with RO_FRAC_W fraction bits. The shift is
  // RO_FRAC_W - e, at most 6, so no bit is lost.
  assign scaled = SCALED_W'(magnitude) << i_shift;

  // Compare with the three thresholds
  assign above_t1 = scaled >= SCALED_W'(i_t1);
  assign above_t2 = scaled >= SCALED_W'(i_t2);
  assign above_t3 = scaled >= SCALED_W'(i_t3);

  // Count the thresholds reached, none for a tie
  assign o_tie = (i_sum == '0);
  assign o_positive = !i_sum[RO_SUM_W-1] && !o_tie;
  assign o_class = o_tie ? '0 : CLASS_W'(above_t1) + CLASS_W'(above_t2) + CLASS_W'(above_t3);

endmodule
