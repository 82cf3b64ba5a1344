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
    input logic i_stuck_fail,
    input logic i_clear,
    input logic i_req,
    input logic i_write,
    input logic i_dwell_start,
    input logic i_dwell_zero,
    input logic i_release,
    input logic i_off_start,
    input logic i_rise_held
);

  // Kinds of power-down, by what ended the last power-up
  typedef enum logic [2:0] {
    FALL_RESET        = 3'd0,
    FALL_END          = 3'd1,
    FALL_RISE_TIMEOUT = 3'd2,
    FALL_FALL_TIMEOUT = 3'd3,
    FALL_CLEAR        = 3'd4
  } fall_kind_e;

  fall_kind_e fall_kind_r;

  // Record the last power-down, a later event taking over from an earlier one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fall_kind_r <= FALL_RESET;
    end else if (i_clear && (i_req || i_wait_fall)) begin
      fall_kind_r <= FALL_CLEAR;
    end else if (i_wait_fall && i_timed_out && i_ack) begin
      fall_kind_r <= FALL_FALL_TIMEOUT;
    end else if (i_wait_rise && i_timed_out && !i_ack) begin
      fall_kind_r <= FALL_RISE_TIMEOUT;
    end else if (i_release) begin
      fall_kind_r <= FALL_END;
    end
  end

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

  // Complement writes, and the dwell after the last one with and without extra cycles
  c_write_phase :
  cover property (@(posedge i_clk) i_rst_n && i_write);

  c_dwell_zero :
  cover property (@(posedge i_clk) i_rst_n && i_dwell_start && i_dwell_zero);

  c_dwell_nonzero :
  cover property (@(posedge i_clk) i_rst_n && i_dwell_start && !i_dwell_zero);

  // The off-time starts after each kind of power-down
  c_off_after_end :
  cover property (@(posedge i_clk) i_rst_n && i_off_start && (fall_kind_r == FALL_END));

  c_off_after_rise_timeout :
  cover property (@(posedge i_clk) i_rst_n && i_off_start && (fall_kind_r == FALL_RISE_TIMEOUT));

  c_off_after_fall_timeout :
  cover property (@(posedge i_clk) i_rst_n && i_off_start && (fall_kind_r == FALL_FALL_TIMEOUT));

  c_off_after_clear :
  cover property (@(posedge i_clk) i_rst_n && i_off_start && (fall_kind_r == FALL_CLEAR));

  c_off_after_reset :
  cover property (@(posedge i_clk) i_rst_n && i_off_start && (fall_kind_r == FALL_RESET));

  // A power-up waits for the off-time
  c_rise_held :
  cover property (@(posedge i_clk) i_rst_n && i_rise_held);

endmodule
