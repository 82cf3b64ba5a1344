// PUF sequencer cover points

module igp_cover_puf (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_wait_rise,
    input logic i_wait_fall,
    input logic i_timed_out,
    input logic i_ack,
    input logic i_done,
    input logic i_power_fail,
    input logic i_bias_fail,
    input logic i_stuck_fail
);

  // Acknowledge timeouts
  c_ack_never_rises :
  cover property (@(posedge i_clk) i_rst_n && i_wait_rise && i_timed_out && !i_ack);

  c_ack_never_falls :
  cover property (@(posedge i_clk) i_rst_n && i_wait_fall && i_timed_out && i_ack);

  // Health failures, each test on its own
  c_health_bias :
  cover property (@(posedge i_clk) i_rst_n && i_done && !i_power_fail && i_bias_fail && !i_stuck_fail);

  c_health_stuck :
  cover property (@(posedge i_clk) i_rst_n && i_done && !i_power_fail && i_stuck_fail && !i_bias_fail);

  c_health_both :
  cover property (@(posedge i_clk) i_rst_n && i_done && !i_power_fail && i_stuck_fail && i_bias_fail);

endmodule
