// RO readout outcome cover points

module igp_cover_ro_seq (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ro,
    input logic i_done,
    input logic i_power_fail,
    input logic i_window_fail,
    input logic i_class0_fail,
    input logic i_bias_fail,
    input logic i_stuck_fail,
    input logic i_wait_rise,
    input logic i_wait_fall,
    input logic i_timed_out,
    input logic i_ack
);

  typedef enum int unsigned {
    E_WINDOW     = 0,
    E_CLASS0     = 1,
    E_BIAS       = 2,
    E_STUCK      = 3,
    E_NEVER_RISE = 4,
    E_NEVER_FALL = 5
  } event_e;
  localparam int unsigned NUM_E = 6;

  // Flops of their own read the bound signals before the edge updates them. Nothing
  // is counted at the first edge, before the flops hold defined values.
  logic armed_r = 1'b0;
  logic health_end;
  logic [NUM_E-1:0] seen;
  logic [NUM_E-1:0] seen_r;

  assign health_end = i_rst_n && i_done && i_ro && !i_power_fail;
  assign seen = {
    i_rst_n && i_wait_fall && i_timed_out && i_ack,
    i_rst_n && i_wait_rise && i_timed_out && !i_ack,
    health_end && i_stuck_fail,
    health_end && i_bias_fail,
    health_end && i_class0_fail,
    health_end && i_window_fail
  };

  always_ff @(posedge i_clk) begin
    armed_r <= 1'b1;
    seen_r  <= seen;
  end

  // Health failures of an RO readout
  c_ro_health_window :
  cover property (@(posedge i_clk) armed_r && seen_r[E_WINDOW]);

  c_ro_health_class0 :
  cover property (@(posedge i_clk) armed_r && seen_r[E_CLASS0]);

  c_ro_health_bias :
  cover property (@(posedge i_clk) armed_r && seen_r[E_BIAS]);

  c_ro_health_stuck :
  cover property (@(posedge i_clk) armed_r && seen_r[E_STUCK]);

  // Acknowledge timeouts of the RO power switch
  c_ro_ack_never_rises :
  cover property (@(posedge i_clk) armed_r && seen_r[E_NEVER_RISE]);

  c_ro_ack_never_falls :
  cover property (@(posedge i_clk) armed_r && seen_r[E_NEVER_FALL]);

endmodule
