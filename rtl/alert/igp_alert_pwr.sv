// Alert, zeroize and clock-enable controller

module igp_alert_pwr
  import igp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cg_test_en,

    // Clock enables
    input  logic [NUM_CG-1:0] i_unit_busy,
    input  logic [NUM_CG-1:0] i_unit_wake,
    output logic [NUM_CG-1:0] o_cg_en,

    // Alert sources
    input logic [  NUM_RECOV-1:0] i_recov_event,
    input logic [  NUM_RECOV-1:0] i_recov_clear,
    input logic [NUM_FSM_SRC-1:0] i_fsm_err,
    input logic [    NUM_DUP-1:0] i_fsm_mismatch,
    input logic                   i_fault_posted,
    input logic                   i_lockstep_err,
    input logic                   i_keystream_err,
    input logic                   i_lockstep_defer,

    // Zeroize
    input  logic i_zeroize_req,
    input  logic i_wipe_busy,
    input  logic i_dispatch_idle,
    output logic o_zeroize_start,
    output logic o_zeroize_active,

    // Alert state
    output logic [NUM_RECOV-1:0] o_recov_cause,
    output logic [NUM_FATAL-1:0] o_fatal_cause,
    output logic                 o_recov_new,
    output logic                 o_alert_recov,
    output logic                 o_alert_fatal,
    output logic                 o_fatal,
    output logic                 o_fsm_err
);

  localparam int unsigned WAIT_W = 2;

  // The test enable is applied in each clock-gate wrapper
  logic unused_test_en;
  assign unused_test_en = i_cg_test_en;

  logic [NUM_RECOV-1:0] recov_cause_r;
  logic [NUM_RECOV-1:0] recov_cause_nxt;
  logic recov_new_r;
  logic [NUM_FATAL-1:0] fatal_cause_r;
  logic [NUM_FATAL-1:0] fatal_cause_nxt;
  logic fatal_zeroized_r;
  logic fatal_zeroized_nxt;
  logic zeroize_r;
  logic zeroize_copy_r;
  logic zeroize_nxt;
  logic zeroize_start_r;
  logic zeroize_begin;
  logic zeroize_end;
  logic wipe_seen_r;
  logic wipe_seen_nxt;
  logic [WAIT_W-1:0] wait_r;
  logic [WAIT_W-1:0] wait_nxt;
  logic wipe_over;

  // Recoverable causes, where a new event wins over a clear
  assign recov_cause_nxt = (recov_cause_r & ~i_recov_clear) | i_recov_event;

  // Fatal causes stay until reset
  always_comb begin
    fatal_cause_nxt = fatal_cause_r;
    if (|i_fsm_err) begin
      fatal_cause_nxt[FATAL_FSM] = 1'b1;
    end
    if (|i_fsm_mismatch) begin
      fatal_cause_nxt[FATAL_MISMATCH] = 1'b1;
    end
    if (i_fault_posted) begin
      fatal_cause_nxt[FATAL_FAULT] = 1'b1;
    end
    if (i_lockstep_err && !i_lockstep_defer) begin
      fatal_cause_nxt[FATAL_LOCKSTEP] = 1'b1;
    end
    if (i_keystream_err && !i_lockstep_defer) begin
      fatal_cause_nxt[FATAL_KEYSTREAM] = 1'b1;
    end
  end

  // Zeroize flag, raised by a request or an unserved fatal and dropped after the wipe
  always_comb begin
    zeroize_begin = !zeroize_r && (i_zeroize_req || ((|fatal_cause_nxt) && !fatal_zeroized_r));
    fatal_zeroized_nxt = fatal_zeroized_r || (zeroize_begin && (|fatal_cause_nxt));

    wipe_seen_nxt = wipe_seen_r;
    wait_nxt = wait_r;
    if (zeroize_begin) begin
      wipe_seen_nxt = 1'b0;
      wait_nxt = '0;
    end else if (zeroize_r) begin
      wipe_seen_nxt = wipe_seen_r || i_wipe_busy;
      if (wait_r != '1) begin
        wait_nxt = wait_r + WAIT_W'(1'b1);
      end
    end

    // The wipe is over once its busy flag was seen, or could have been seen, and has dropped
    wipe_over   = !i_wipe_busy && (wipe_seen_r || (wait_r == '1));
    zeroize_end = zeroize_r && !zeroize_start_r && wipe_over && i_dispatch_idle;
    zeroize_nxt = zeroize_begin || (zeroize_r && !zeroize_end);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recov_cause_r    <= '0;
      recov_new_r      <= 1'b0;
      fatal_cause_r    <= '0;
      fatal_zeroized_r <= 1'b0;
      zeroize_start_r  <= 1'b0;
      wipe_seen_r      <= 1'b0;
      wait_r           <= '0;
    end else begin
      recov_cause_r    <= recov_cause_nxt;
      recov_new_r      <= |(i_recov_event & ~recov_cause_r);
      fatal_cause_r    <= fatal_cause_nxt;
      fatal_zeroized_r <= fatal_zeroized_nxt;
      zeroize_start_r  <= zeroize_begin;
      wipe_seen_r      <= wipe_seen_nxt;
      wait_r           <= wait_nxt;
    end
  end

  // Duplicated zeroize flag
  igp_flop #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_zeroize (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (zeroize_nxt),
      .o_q    (zeroize_r)
  );

  igp_flop #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_zeroize_copy (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (zeroize_nxt),
      .o_q    (zeroize_copy_r)
  );

  assign o_fsm_err        = (zeroize_r != zeroize_copy_r);

  assign o_zeroize_start  = zeroize_start_r;
  assign o_zeroize_active = zeroize_r;
  assign o_recov_cause    = recov_cause_r;
  assign o_fatal_cause    = fatal_cause_r;
  assign o_recov_new      = recov_new_r;
  assign o_alert_recov    = |recov_cause_r;
  assign o_alert_fatal    = |fatal_cause_r;
  assign o_fatal          = |fatal_cause_r;

  // Clock enables, latched by each gate cell
  assign o_cg_en          = i_unit_busy | i_unit_wake | {NUM_CG{zeroize_r}} | {NUM_CG{!i_rst_n}};

`ifndef SYNTHESIS
  // Antecedents that span an edge also check the reset, because a reset held low for one
  // edge only has risen again before the assertions run at that edge

  // The start pulse marks the first cycle of the flag
  a_start_on_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_zeroize_start |-> o_zeroize_active && !$past(
      o_zeroize_active
  ));
  a_rise_has_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $rose(
      o_zeroize_active
  ) |-> o_zeroize_start);

  // Every clock runs in reset and during a zeroize
  a_enables_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> (o_cg_en == '1));
  a_enables_in_zeroize :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_zeroize_active |-> (o_cg_en == '1));

  // Fatal alert and causes are sticky
  a_fatal_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_alert_fatal |=> o_alert_fatal);
  for (genvar cause = 0; cause < NUM_FATAL; cause++) begin : g_fatal_sticky
    a_fatal_cause_sticky :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && o_fatal_cause[cause] |=> o_fatal_cause[cause]);
  end
  // A posted fault sets its cause at the next edge
  a_fault_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_fault_posted |=> o_fatal_cause[FATAL_FAULT]);

  // A lockstep error sets its cause at the next edge unless the window defers it
  a_lockstep_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_lockstep_err && !i_lockstep_defer |=> o_fatal_cause[FATAL_LOCKSTEP]);
  a_lockstep_deferred :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && !o_fatal_cause[FATAL_LOCKSTEP] && i_lockstep_defer |=>
      !o_fatal_cause[FATAL_LOCKSTEP]);

  // The keystream check's flag is held back in the same way
  a_keystream_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_keystream_err && !i_lockstep_defer |=> o_fatal_cause[FATAL_KEYSTREAM]);
  a_keystream_deferred :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && !o_fatal_cause[FATAL_KEYSTREAM] && i_lockstep_defer |=>
      !o_fatal_cause[FATAL_KEYSTREAM]);

  a_fatal_zeroizes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && $past(
      i_rst_n
  ) && $rose(
      o_alert_fatal
  ) |-> ##[0:1] o_zeroize_active);

  // The flag never falls before the wipe and the dispatcher are done
  a_end_after_wipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $fell(
      o_zeroize_active
  ) |-> $past(
      !i_wipe_busy && i_dispatch_idle
  ));

  // Both flag copies agree
  a_copies_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_fsm_err);
`endif

endmodule
