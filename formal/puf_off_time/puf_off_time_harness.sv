// PUF off-time proof

module puf_off_time_harness
  import igp_pkg::*;
(
    input logic    i_rst_n,
    input config_t i_cfg,
    input logic    i_clear,
    input logic    i_start,
    input logic    i_release,
    input logic    i_wake,
    input logic    i_pwr_ack
);

  localparam int unsigned OFF_W = $bits(i_cfg.pwr_off);
  localparam int unsigned H_WAIT_ACK = 2;
  localparam int unsigned H_SETTLE = 3;
  localparam int unsigned H_ON = 4;

  // The ungated clock, one phase per solver step
  logic clk;

  puf_off_time_clock u_clock (.o_clk(clk));

  // Every input but the acknowledge comes from a flop on the ungated clock, as in the
  // block. Reset is held in the first cycle and free afterwards. The acknowledge is
  // asynchronous and free in every step.
  logic rst_n_r = 1'b0;
  config_t cfg_r;
  logic clear_r;
  logic start_r;
  logic release_r;
  logic wake_r;

  always_ff @(posedge clk) begin
    rst_n_r   <= i_rst_n;
    cfg_r     <= i_cfg;
    clear_r   <= i_clear;
    start_r   <= i_start;
    release_r <= i_release;
    wake_r    <= i_wake;
  end

  // The handshake's clock stops unless its clock request, its busy flag, a start, a
  // clear, reset or an arbitrary wake holds the gate open, as at the top level, where
  // the other wake terms of the PUF sequencer stand for the free wake
  logic pwr_req;
  logic clk_req;
  logic busy;
  logic gate_en;
  logic hs_clk;

  assign gate_en = clk_req || busy || start_r || clear_r || !rst_n_r || wake_r;

  igp_cg u_gate (
      .i_clk    (clk),
      .i_en     (gate_en),
      .i_test_en(1'b0),
      .o_clk    (hs_clk)
  );

  // One power domain, with start, release and clear at any time. Both domains of the
  // sequencer are instances of this handshake.
  igp_pwr_hs #(
      .TIMER_W(OFF_W)
  ) u_hs (
      .i_clk     (hs_clk),
      .i_sync_clk(clk),
      .i_rst_n   (rst_n_r),
      .i_timeout (cfg_r.pwr_timeout),
      .i_settle  (cfg_r.pwr_settle),
      .i_off     (cfg_r.pwr_off),
      .i_clear   (clear_r),
      .i_start   (start_r),
      .i_release (release_r),
      .o_powered (),
      .o_up_fail (),
      .o_down_end(),
      .o_fail    (),
      .o_pwr_req (pwr_req),
      .i_pwr_ack (i_pwr_ack),
      .o_clk_req (clk_req),
      .o_busy    (busy),
      .o_fsm_err ()
  );

  // First cycle, in which reset is applied
  logic init_r = 1'b1;
  always_ff @(posedge clk) init_r <= 1'b0;

  // Synchronize the acknowledge with two flops of the harness's own on the ungated clock
  logic ack_meta_r;
  logic ack_sync_r;

  always_ff @(posedge clk) begin
    if (!rst_n_r) begin
      ack_meta_r <= 1'b0;
      ack_sync_r <= 1'b0;
    end else begin
      ack_meta_r <= i_pwr_ack;
      ack_sync_r <= ack_meta_r;
    end
  end

  // Count the cycles of the ungated clock in a row with the synchronized acknowledge and
  // the request low. The extra bit saturates the count above every PWR_OFF value.
  logic [OFF_W:0] off_count_r;

  always_ff @(posedge clk) begin
    if (!rst_n_r || ack_sync_r || pwr_req) begin
      off_count_r <= '0;
    end else if (!off_count_r[OFF_W]) begin
      off_count_r <= off_count_r + 1'b1;
    end
  end

  // Keep the request, the limit and the gate of the cycle before. tick_r is high in the
  // cycle after each edge that the handshake's clock took.
  logic pwr_req_r;
  logic [OFF_W-1:0] pwr_off_r;
  logic tick_r;
  logic ack_sync_d_r;

  always_ff @(posedge clk) begin
    pwr_req_r <= pwr_req;
    pwr_off_r <= cfg_r.pwr_off;
    tick_r    <= gate_en;
    if (!rst_n_r) begin
      ack_sync_d_r <= 1'b0;
    end else begin
      ack_sync_d_r <= ack_sync_r;
    end
  end

  // Every check reads flops of the ungated clock and of the handshake alone, which hold
  // their values through both steps of a cycle
  always_comb begin
    if (!init_r) begin
      // The request rises only after PWR_OFF such cycles, the first time after reset
      // included, whether or not the handshake's clock ran in them
      a_off_time : assert (pwr_req_r || !pwr_req || (off_count_r >= {1'b0, pwr_off_r}));

      // The handshake's clock takes the edge at the end of every cycle with the
      // synchronized acknowledge high, so the off count restarts after a one-cycle
      // acknowledge too
      a_ack_seen : assert (!ack_sync_d_r || (tick_r && (u_hs.off_r == '0)));

      // Lemmas that close the induction: the state is one-hot, the request is high
      // exactly in the states from the request's rise to the release, both
      // synchronizers agree, and the handshake's own off count never runs ahead of the
      // harness count
      a_state_onehot : assert ($countones(u_hs.fsm_r) == 1);
      a_req_state : assert (pwr_req == (u_hs.fsm_r[H_WAIT_ACK] || u_hs.fsm_r[H_SETTLE] ||
                                        u_hs.fsm_r[H_ON]));
      a_sync_match : assert ((u_hs.u_ack_sync.meta_r == ack_meta_r) &&
                             (u_hs.u_ack_sync.sync_r == ack_sync_r));
      a_count_ahead : assert ({1'b0, u_hs.off_r} <= off_count_r);
    end
  end

  // Show rises after a power-down, after a drop by a clear and after a drop by reset,
  // one at the exact limit, and one whose off-time follows a one-cycle acknowledge that
  // came while the handshake's clock was stopped
  logic risen_r;
  logic clear_drop_r = 1'b0;
  logic reset_drop_r = 1'b0;
  logic stopped_pulse_r = 1'b0;
  logic tick_d_r;
  logic ack_sync_dd_r;
  logic rise;

  assign rise = pwr_req && !pwr_req_r;

  always_ff @(posedge clk) begin
    if (!rst_n_r) begin
      risen_r <= 1'b0;
    end else if (rise) begin
      risen_r <= 1'b1;
    end
    if (rise) begin
      clear_drop_r <= 1'b0;
      reset_drop_r <= 1'b0;
      stopped_pulse_r <= 1'b0;
    end
    if (rst_n_r && clear_r && pwr_req) begin
      clear_drop_r <= 1'b1;
    end
    if (!init_r && !rst_n_r && pwr_req) begin
      reset_drop_r <= 1'b1;
    end

    // A synchronized acknowledge high for one cycle, with no edge of the handshake's
    // clock at the end of the cycle before it
    if (!rst_n_r) begin
      tick_d_r <= 1'b1;
      ack_sync_dd_r <= 1'b0;
    end else begin
      tick_d_r <= tick_r;
      ack_sync_dd_r <= ack_sync_d_r;
      if (!ack_sync_dd_r && ack_sync_d_r && !ack_sync_r && !tick_d_r) begin
        stopped_pulse_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!init_r && rst_n_r) begin
      c_second_rise : cover (risen_r && rise && (pwr_off_r > OFF_W'(2)));
      c_rise_after_clear : cover (clear_drop_r && rise && (pwr_off_r > OFF_W'(2)));
      c_rise_after_reset : cover (reset_drop_r && rise && (pwr_off_r > OFF_W'(2)));
      c_rise_at_limit :
      cover (rise && (off_count_r == {1'b0, pwr_off_r} + 1'b1) && (pwr_off_r > OFF_W'(2)));
      c_rise_after_stopped_pulse :
      cover (stopped_pulse_r && rise && (pwr_off_r > OFF_W'(2)));
    end
  end

endmodule
