// PUF off-time proof

module puf_off_time_harness
  import igp_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input config_t i_cfg,
    input logic    i_clear,
    input logic    i_start,
    input logic    i_release,
    input logic    i_pwr_ack
);

  localparam int unsigned OFF_W = $bits(i_cfg.pwr_off);

  logic pwr_req;

  // One power domain, with start, release and clear at any time. Both domains of the
  // sequencer are instances of this handshake.
  igp_pwr_hs #(
      .TIMER_W(OFF_W)
  ) u_hs (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_timeout (i_cfg.pwr_timeout),
      .i_settle  (i_cfg.pwr_settle),
      .i_off     (i_cfg.pwr_off),
      .i_clear   (i_clear),
      .i_start   (i_start),
      .i_release (i_release),
      .o_powered (),
      .o_up_fail (),
      .o_down_end(),
      .o_fail    (),
      .o_pwr_req (pwr_req),
      .i_pwr_ack (i_pwr_ack),
      .o_clk_req (),
      .o_busy    (),
      .o_fsm_err ()
  );

  // Reset in the first cycle, free afterwards
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // Synchronize the acknowledge with two flops of the harness's own
  logic ack_meta_r;
  logic ack_sync_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_meta_r <= 1'b0;
      ack_sync_r <= 1'b0;
    end else begin
      ack_meta_r <= i_pwr_ack;
      ack_sync_r <= ack_meta_r;
    end
  end

  // Count the cycles in a row with the synchronized acknowledge and the request low.
  // The extra bit saturates the count above every PWR_OFF value.
  logic [OFF_W:0] off_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || ack_sync_r || pwr_req) begin
      off_count_r <= '0;
    end else if (!off_count_r[OFF_W]) begin
      off_count_r <= off_count_r + 1'b1;
    end
  end

  // Keep the request and the limit of the cycle before
  logic pwr_req_r;
  logic [OFF_W-1:0] pwr_off_r;

  always_ff @(posedge i_clk) begin
    pwr_req_r <= pwr_req;
    pwr_off_r <= i_cfg.pwr_off;
  end

  // The request rises only after PWR_OFF such cycles, the first time after reset included
  a_off_time :
  assert property (@(posedge i_clk) init_r || pwr_req_r || !pwr_req ||
      (off_count_r >= {1'b0, pwr_off_r}));

  // Lemmas that close the induction: the state is one-hot, both synchronizers agree,
  // and the handshake's own off count never runs ahead of the harness count
  a_state_onehot :
  assert property (@(posedge i_clk) init_r || ($countones(u_hs.fsm_r) == 1));

  a_sync_match :
  assert property (@(posedge i_clk) init_r || ((u_hs.u_ack_sync.meta_r == ack_meta_r) &&
      (u_hs.u_ack_sync.sync_r == ack_sync_r)));

  a_count_ahead :
  assert property (@(posedge i_clk) init_r || ({1'b0, u_hs.off_r} <= off_count_r));

  // Show rises after a power-down, after a drop by a clear and after a drop by reset,
  // and one at the exact limit
  logic risen_r;
  logic clear_drop_r = 1'b0;
  logic reset_drop_r = 1'b0;
  logic rise;

  assign rise = pwr_req && !pwr_req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      risen_r <= 1'b0;
    end else if (rise) begin
      risen_r <= 1'b1;
    end
    if (rise) begin
      clear_drop_r <= 1'b0;
      reset_drop_r <= 1'b0;
    end
    if (i_rst_n && i_clear && pwr_req) begin
      clear_drop_r <= 1'b1;
    end
    if (!init_r && !i_rst_n && pwr_req) begin
      reset_drop_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!init_r && i_rst_n) begin
      c_second_rise : cover (risen_r && rise && (pwr_off_r > OFF_W'(2)));
      c_rise_after_clear : cover (clear_drop_r && rise && (pwr_off_r > OFF_W'(2)));
      c_rise_after_reset : cover (reset_drop_r && rise && (pwr_off_r > OFF_W'(2)));
      c_rise_at_limit :
      cover (rise && (off_count_r == {1'b0, pwr_off_r} + 1'b1) && (pwr_off_r > OFF_W'(2)));
    end
  end

endmodule
