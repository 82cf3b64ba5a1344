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

  // Take every point into flops of its own, which read the bound signals before the
  // edge updates them. Nothing is counted at the first edge, before the flops hold
  // defined values.
  logic armed_r = 1'b0;
  logic never_rises_r;
  logic never_falls_r;
  logic health_end;
  logic bias_r;
  logic stuck_r;
  logic both_r;
  logic write_r;
  logic dwell_zero_r;
  logic dwell_nonzero_r;
  logic off_start;
  logic off_end_r;
  logic off_rise_timeout_r;
  logic off_fall_timeout_r;
  logic off_clear_r;
  logic off_reset_r;
  logic rise_held_r;

  assign health_end = i_rst_n && i_done && !i_power_fail;
  assign off_start  = i_rst_n && i_off_start;

  always_ff @(posedge i_clk) begin
    armed_r <= 1'b1;
    never_rises_r <= i_rst_n && i_wait_rise && i_timed_out && !i_ack;
    never_falls_r <= i_rst_n && i_wait_fall && i_timed_out && i_ack;
    bias_r <= health_end && i_bias_fail && !i_stuck_fail;
    stuck_r <= health_end && i_stuck_fail && !i_bias_fail;
    both_r <= health_end && i_stuck_fail && i_bias_fail;
    write_r <= i_rst_n && i_write;
    dwell_zero_r <= i_rst_n && i_dwell_start && i_dwell_zero;
    dwell_nonzero_r <= i_rst_n && i_dwell_start && !i_dwell_zero;
    off_end_r <= off_start && (fall_kind_r == FALL_END);
    off_rise_timeout_r <= off_start && (fall_kind_r == FALL_RISE_TIMEOUT);
    off_fall_timeout_r <= off_start && (fall_kind_r == FALL_FALL_TIMEOUT);
    off_clear_r <= off_start && (fall_kind_r == FALL_CLEAR);
    off_reset_r <= off_start && (fall_kind_r == FALL_RESET);
    rise_held_r <= i_rst_n && i_rise_held;
  end

  // Acknowledge timeouts
  c_ack_never_rises :
  cover property (@(posedge i_clk) armed_r && never_rises_r);

  c_ack_never_falls :
  cover property (@(posedge i_clk) armed_r && never_falls_r);

  // Health failures, each test on its own
  c_health_bias :
  cover property (@(posedge i_clk) armed_r && bias_r);

  c_health_stuck :
  cover property (@(posedge i_clk) armed_r && stuck_r);

  c_health_both :
  cover property (@(posedge i_clk) armed_r && both_r);

  // Complement writes, and the dwell after the last one with and without extra cycles
  c_write_phase :
  cover property (@(posedge i_clk) armed_r && write_r);

  c_dwell_zero :
  cover property (@(posedge i_clk) armed_r && dwell_zero_r);

  c_dwell_nonzero :
  cover property (@(posedge i_clk) armed_r && dwell_nonzero_r);

  // The off-time starts after each kind of power-down
  c_off_after_end :
  cover property (@(posedge i_clk) armed_r && off_end_r);

  c_off_after_rise_timeout :
  cover property (@(posedge i_clk) armed_r && off_rise_timeout_r);

  c_off_after_fall_timeout :
  cover property (@(posedge i_clk) armed_r && off_fall_timeout_r);

  c_off_after_clear :
  cover property (@(posedge i_clk) armed_r && off_clear_r);

  c_off_after_reset :
  cover property (@(posedge i_clk) armed_r && off_reset_r);

  // A power-up waits for the off-time
  c_rise_held :
  cover property (@(posedge i_clk) armed_r && rise_held_r);

endmodule
