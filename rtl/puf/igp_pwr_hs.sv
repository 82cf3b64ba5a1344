// Power-switch handshake

module igp_pwr_hs #(
    parameter int unsigned TIMER_W = 16
) (
    input  logic               i_clk,
    input  logic               i_sync_clk,
    input  logic               i_rst_n,
    input  logic [TIMER_W-1:0] i_timeout,
    input  logic [TIMER_W-1:0] i_settle,
    input  logic [TIMER_W-1:0] i_off,
    input  logic               i_clear,
    input  logic               i_start,
    input  logic               i_release,
    output logic               o_powered,
    output logic               o_up_fail,
    output logic               o_down_end,
    output logic               o_fail,
    output logic               o_pwr_req,
    input  logic               i_pwr_ack,
    output logic               o_clk_req,
    output logic               o_busy,
    output logic               o_fsm_err
);

  typedef enum int unsigned {
    H_IDLE      = 0,
    H_WAIT_LOW  = 1,
    H_WAIT_ACK  = 2,
    H_SETTLE    = 3,
    H_ON        = 4,
    H_WAIT_FALL = 5,
    H_OFF       = 6
  } hs_state_e;
  localparam int unsigned NUM_H = 7;
  localparam logic [NUM_H-1:0] FSM_IDLE = NUM_H'(1) << H_IDLE;

  localparam int unsigned FLUSH_W = 2;
  localparam logic [FLUSH_W-1:0] SYNC_WAIT = FLUSH_W'(2);

  logic [NUM_H-1:0] fsm_r;
  logic [NUM_H-1:0] fsm_nxt;

  logic ack_sync;
  logic [TIMER_W-1:0] timer_r;
  logic [TIMER_W-1:0] timer_nxt;
  logic [FLUSH_W-1:0] flush_r;
  logic [FLUSH_W-1:0] flush_nxt;
  logic [TIMER_W-1:0] off_r;
  logic [TIMER_W-1:0] off_nxt;
  logic pwr_req_r;
  logic pwr_req_nxt;
  logic power_fail_r;
  logic power_fail_nxt;

  logic start;
  logic up_fail;
  logic down_end;
  logic waiting;
  logic ack_waiting;
  logic timer_keep;
  logic timer_step;
  logic timed_out;
  logic settle_over;
  logic flushed;
  logic off_done;
  logic off_step;

  // Control state flops
  igp_flop #(
      .WIDTH      (NUM_H),
      .RESET_VALUE(FSM_IDLE)
  ) u_fsm (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (fsm_nxt),
      .o_q    (fsm_r)
  );

  // Synchronize the power acknowledge before anything looks at it. The synchronizer
  // runs on the ungated clock, so it sees every edge of the acknowledge while the
  // handshake's own clock is stopped, and its output wakes that clock below.
  igp_sync u_ack_sync (
      .i_clk  (i_sync_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_pwr_ack),
      .o_q    (ack_sync)
  );

  // Decode events
  assign start = fsm_r[H_IDLE] && i_start;
  assign timed_out = (timer_r == i_timeout);
  assign settle_over = ({1'b0, timer_r} + 1'b1) >= {1'b0, i_settle};
  assign flushed = (flush_r == SYNC_WAIT);
  assign off_done = (off_r >= i_off);

  // Step through power-up, the powered phase and power-down
  always_comb begin
    fsm_nxt = '0;
    if (fsm_r[H_IDLE]) begin
      if (i_start) begin
        fsm_nxt[H_WAIT_LOW] = 1'b1;
      end else begin
        fsm_nxt[H_IDLE] = 1'b1;
      end
    end
    if (fsm_r[H_WAIT_LOW]) begin
      if (!ack_sync && flushed && off_done) begin
        fsm_nxt[H_WAIT_ACK] = 1'b1;
      end else if (timed_out) begin
        fsm_nxt[H_IDLE] = 1'b1;
      end else begin
        fsm_nxt[H_WAIT_LOW] = 1'b1;
      end
    end
    if (fsm_r[H_WAIT_ACK]) begin
      if (ack_sync) begin
        fsm_nxt[H_SETTLE] = 1'b1;
      end else if (timed_out) begin
        fsm_nxt[H_IDLE] = 1'b1;
      end else begin
        fsm_nxt[H_WAIT_ACK] = 1'b1;
      end
    end
    if (fsm_r[H_SETTLE]) begin
      if (settle_over) begin
        fsm_nxt[H_ON] = 1'b1;
      end else begin
        fsm_nxt[H_SETTLE] = 1'b1;
      end
    end
    if (fsm_r[H_ON]) begin
      if (i_release) begin
        fsm_nxt[H_WAIT_FALL] = 1'b1;
      end else begin
        fsm_nxt[H_ON] = 1'b1;
      end
    end
    if (fsm_r[H_WAIT_FALL]) begin
      if (!ack_sync) begin
        fsm_nxt[H_OFF] = 1'b1;
      end else if (timed_out) begin
        fsm_nxt[H_IDLE] = 1'b1;
      end else begin
        fsm_nxt[H_WAIT_FALL] = 1'b1;
      end
    end
    // An acknowledge that rises again on its own fails like the wait before a power-up
    if (fsm_r[H_OFF]) begin
      if (off_done || timed_out) begin
        fsm_nxt[H_IDLE] = 1'b1;
      end else begin
        fsm_nxt[H_OFF] = 1'b1;
      end
    end
    if (i_clear) begin
      fsm_nxt = FSM_IDLE;
    end
  end

  // Mark the end of a failed power-up and of a power-down
  assign up_fail = (fsm_r[H_WAIT_LOW] || fsm_r[H_WAIT_ACK]) && fsm_nxt[H_IDLE] && !i_clear;
  assign down_end = (fsm_r[H_WAIT_FALL] || fsm_r[H_OFF]) && fsm_nxt[H_IDLE] && !i_clear;

  // Count cycles in each waiting state. Before the power-up and after the fall only
  // the cycles with the acknowledge high count, so a long off-time never times out.
  assign waiting = fsm_r[H_WAIT_ACK] || fsm_r[H_SETTLE] || fsm_r[H_WAIT_FALL];
  assign ack_waiting = fsm_r[H_WAIT_LOW] || fsm_r[H_OFF];
  assign timer_keep = (waiting || ack_waiting) && (fsm_nxt == fsm_r);
  assign timer_step = waiting || ack_sync;

  always_comb begin
    timer_nxt = '0;
    if (timer_keep) begin
      timer_nxt = timer_r + TIMER_W'(timer_step);
    end
  end

  // Give the acknowledge synchronizer time to flush before the request may rise
  always_comb begin
    flush_nxt = '0;
    if (fsm_r[H_WAIT_LOW] && fsm_nxt[H_WAIT_LOW]) begin
      flush_nxt = flushed ? flush_r : flush_r + 1'b1;
    end
  end

  // Off-time: consecutive cycles with the acknowledge and the request low. No clear
  // restarts it, because a zeroize may drop the request at any point of a readout.
  assign off_step = !ack_sync && !pwr_req_r && !off_done;

  always_comb begin
    off_nxt = off_r;
    if (ack_sync || pwr_req_r) begin
      off_nxt = '0;
    end else if (off_step) begin
      off_nxt = off_r + 1'b1;
    end
  end

  // Power request and failure flag
  always_comb begin
    pwr_req_nxt = pwr_req_r;
    power_fail_nxt = power_fail_r;
    if (i_clear) begin
      pwr_req_nxt = 1'b0;
      power_fail_nxt = 1'b0;
    end else if (start) begin
      power_fail_nxt = 1'b0;
    end else begin
      if (fsm_r[H_WAIT_LOW] && fsm_nxt[H_WAIT_ACK]) begin
        pwr_req_nxt = 1'b1;
      end
      if (up_fail) begin
        pwr_req_nxt = 1'b0;
        power_fail_nxt = 1'b1;
      end
      if (fsm_r[H_ON] && fsm_nxt[H_WAIT_FALL]) begin
        pwr_req_nxt = 1'b0;
      end
      if (fsm_r[H_WAIT_FALL] && fsm_nxt[H_IDLE]) begin
        power_fail_nxt = 1'b1;
      end
      if (fsm_r[H_OFF] && fsm_nxt[H_IDLE] && !off_done) begin
        power_fail_nxt = 1'b1;
      end
    end
  end

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timer_r <= '0;
      flush_r <= '0;
      off_r <= '0;
      pwr_req_r <= 1'b0;
      power_fail_r <= 1'b0;
    end else begin
      timer_r <= timer_nxt;
      flush_r <= flush_nxt;
      off_r <= off_nxt;
      pwr_req_r <= pwr_req_nxt;
      power_fail_r <= power_fail_nxt;
    end
  end

  // Outputs
  assign o_powered = fsm_r[H_ON];
  assign o_up_fail = up_fail;
  assign o_down_end = down_end;
  assign o_fail = power_fail_r;
  assign o_pwr_req = pwr_req_r;
  assign o_busy = !fsm_r[H_IDLE];
  assign o_fsm_err = !$onehot(fsm_r);

  // Keep the clock running until the off-time is over, idle or not. The synchronized
  // acknowledge comes from a flop on the ungated clock, and the clock gate's enable is
  // combinational from this request, so the off counter takes an edge at the end of
  // every cycle in which the acknowledge is high, one cycle long or not.
  assign o_clk_req = ack_sync || !off_done;

`ifndef SYNTHESIS
  // Track the request's low run with the acknowledge low, independently of the design:
  // a synchronizer model of its own and a count on the ungated clock, which never stops.
  // The count rests once it has reached the limit, so it does not toggle in idle.
  logic [1:0] check_sync_r;
  logic [TIMER_W:0] low_run_r;

  always_ff @(posedge i_sync_clk) begin
    if (!i_rst_n) begin
      check_sync_r <= '0;
      low_run_r <= '0;
    end else begin
      check_sync_r <= {check_sync_r[0], i_pwr_ack};
      if (check_sync_r[1] || o_pwr_req) begin
        low_run_r <= '0;
      end else if (low_run_r < (TIMER_W + 1)'(i_off)) begin
        low_run_r <= low_run_r + 1'b1;
      end
    end
  end

  // A clear drops the request at once and leaves no failure behind, and so does reset
  a_clear_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_clear |=> !o_pwr_req && !o_fail);

  a_reset_drops :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_pwr_req && !o_fail);

  // The request rises only after the acknowledge was low, and the powered phase
  // starts only after the acknowledge rose
  a_req_after_ack_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && $rose(o_pwr_req) |-> $past(!ack_sync));

  // The request rises only after the off-time, whatever made it fall and whether or
  // not the handshake's clock ran, against the limit of the cycle before the rise
  a_rise_after_off :
  assert property (@(posedge i_sync_clk) disable iff (!i_rst_n) $past(i_rst_n) && $rose(
      o_pwr_req
  ) |-> (low_run_r >= (TIMER_W + 1)'($past(i_off))));

  a_settle_after_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fsm_r[H_SETTLE] |-> o_pwr_req);

  a_on_powered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fsm_r[H_ON] |-> o_pwr_req);

  a_off_after_fall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fsm_r[H_OFF] |-> !o_pwr_req);

  // The request falls in the cycle after the release
  a_release_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && fsm_r[H_ON] && i_release && !i_clear |=> $fell(
      o_pwr_req
  ));

  // Start only from idle
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> fsm_r[H_IDLE]);

  // No counter wraps
  a_timer_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (timer_keep && timer_step) |-> (timer_r != '1));

  a_off_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) off_step |-> (off_r != '1));
`endif

endmodule
