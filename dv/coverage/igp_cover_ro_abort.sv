// RO readout abort cover points

module igp_cover_ro_abort (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_zeroize_clear,
    input logic i_gate,
    input logic i_stop,
    input logic i_reads,
    input logic i_gap,
    input logic i_enroll
);

  typedef enum int unsigned {
    P_GATE  = 0,
    P_STOP  = 1,
    P_READS = 2,
    P_GAP   = 3
  } phase_e;
  localparam int unsigned NUM_P = 4;

  // Flops of their own read the bound signals before the edge updates them. A cover
  // property alone is sampled by Verilator 5.052 partly after the update and partly
  // before, which can mix two cycles. Nothing is counted at the first edge, before
  // the flops hold defined values.
  logic [NUM_P-1:0] phase;
  logic armed_r = 1'b0;
  logic running_r = 1'b0;
  logic [NUM_P-1:0] zeroized_r;
  logic [NUM_P-1:0] reset_r;

  assign phase = {i_gap && i_enroll, i_reads, i_stop, i_gate};

  always_ff @(posedge i_clk) begin
    armed_r    <= 1'b1;
    running_r  <= i_rst_n;
    zeroized_r <= (i_rst_n && i_zeroize_clear) ? phase : '0;
    reset_r    <= (running_r && !i_rst_n) ? phase : '0;
  end

  // A zeroize clears the front end in each phase of a measurement
  c_ro_zeroize_in_gate :
  cover property (@(posedge i_clk) armed_r && zeroized_r[P_GATE]);

  c_ro_zeroize_in_stop :
  cover property (@(posedge i_clk) armed_r && zeroized_r[P_STOP]);

  c_ro_zeroize_in_reads :
  cover property (@(posedge i_clk) armed_r && zeroized_r[P_READS]);

  c_ro_zeroize_in_enroll_gap :
  cover property (@(posedge i_clk) armed_r && zeroized_r[P_GAP]);

  // The first reset edge finds the front end in each phase
  c_ro_reset_in_gate :
  cover property (@(posedge i_clk) armed_r && reset_r[P_GATE]);

  c_ro_reset_in_stop :
  cover property (@(posedge i_clk) armed_r && reset_r[P_STOP]);

  c_ro_reset_in_reads :
  cover property (@(posedge i_clk) armed_r && reset_r[P_READS]);

  c_ro_reset_in_enroll_gap :
  cover property (@(posedge i_clk) armed_r && reset_r[P_GAP]);

endmodule
