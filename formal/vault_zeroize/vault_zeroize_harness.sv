// Vault zeroize proof

module vault_zeroize_harness
  import igp_pkg::*;
(
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input logic                                    i_cg_test_en,
    input logic      [       NUM_CG-1:0]           i_unit_busy,
    input logic      [       NUM_CG-1:0]           i_unit_wake,
    input logic      [    NUM_RECOV-1:0]           i_recov_event,
    input logic      [    NUM_RECOV-1:0]           i_recov_clear,
    input logic      [  NUM_FSM_SRC-1:0]           i_fsm_err,
    input logic      [      NUM_DUP-1:0]           i_fsm_mismatch,
    input logic                                    i_fault_posted,
    input logic                                    i_lockstep_err,
    input logic                                    i_keystream_err,
    input logic                                    i_lockstep_defer,
    input logic                                    i_zeroize_req,
    input logic                                    i_wipe_busy,
    input logic                                    i_dispatch_idle,
    input logic                                    i_key_valid,
    input logic      [        KEY_W-1:0]           i_key_a,
    input logic      [        KEY_W-1:0]           i_key_b,
    input key_dest_e                               i_key_dest,
    input logic                                    i_root_clear,
    input logic                                    i_root_promote,
    input logic                                    i_derive_start,
    input logic      [       SLOT_W-1:0]           i_derive_slot,
    input logic      [              3:0]           i_derive_parent,
    input logic      [     POLICY_W-1:0]           i_derive_policy,
    input logic      [      LABEL_W-1:0]           i_derive_label,
    input logic                                    i_root_stream,
    input logic                                    i_lane_ready,
    input logic      [    REFRESH_W-1:0]           i_refresh,
    input logic                                    i_refresh_valid,
    input logic      [    NUM_PORTS-1:0]           i_sl_req,
    input logic      [    NUM_PORTS-1:0][SLOT_W-1:0] i_sl_slot
);

  logic [NUM_CG-1:0] cg_en;
  logic zeroize_start;
  logic zeroize_active;
  logic [NUM_PORTS-1:0] sl_ack;
  logic [NUM_PORTS-1:0] sl_err;
  logic [NUM_PORTS-1:0][KEY_W-1:0] sl_key;

  // Zeroize flag
  igp_alert_pwr u_alert_pwr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cg_test_en    (i_cg_test_en),
      .i_unit_busy     (i_unit_busy),
      .i_unit_wake     (i_unit_wake),
      .o_cg_en         (cg_en),
      .i_recov_event   (i_recov_event),
      .i_recov_clear   (i_recov_clear),
      .i_fsm_err       (i_fsm_err),
      .i_fsm_mismatch  (i_fsm_mismatch),
      .i_fault_posted  (i_fault_posted),
      .i_lockstep_err  (i_lockstep_err),
      .i_keystream_err (i_keystream_err),
      .i_lockstep_defer(i_lockstep_defer),
      .i_zeroize_req   (i_zeroize_req),
      .i_wipe_busy     (i_wipe_busy),
      .i_dispatch_idle (i_dispatch_idle),
      .o_zeroize_start (zeroize_start),
      .o_zeroize_active(zeroize_active),
      .o_recov_cause   (),
      .o_fatal_cause   (),
      .o_recov_new     (),
      .o_alert_recov   (),
      .o_alert_fatal   (),
      .o_fatal         (),
      .o_fsm_err       ()
  );

  // Vault on the flag, as at the top level
  igp_vault u_vault (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_zeroize       (zeroize_active),
      .i_key_valid     (i_key_valid),
      .i_key_a         (i_key_a),
      .i_key_b         (i_key_b),
      .i_key_dest      (i_key_dest),
      .i_root_clear    (i_root_clear),
      .i_root_promote  (i_root_promote),
      .i_derive_start  (i_derive_start),
      .i_derive_slot   (i_derive_slot),
      .i_derive_parent (i_derive_parent),
      .i_derive_policy (i_derive_policy),
      .i_derive_label  (i_derive_label),
      .o_derive_check  (),
      .o_derive_done   (),
      .i_root_stream   (i_root_stream),
      .o_root_stream_done(),
      .o_lane_valid    (),
      .o_lane_a        (),
      .o_lane_b        (),
      .o_lane_last     (),
      .i_lane_ready    (i_lane_ready),
      .i_refresh       (i_refresh),
      .i_refresh_valid (i_refresh_valid),
      .i_sl_req        (i_sl_req),
      .i_sl_slot       (i_sl_slot),
      .o_sl_ack        (sl_ack),
      .o_sl_err        (sl_err),
      .o_sl_key        (sl_key),
      .o_root_valid    (),
      .o_slot_valid    (),
      .o_slot_locked   (),
      .o_slot_policy   (),
      .o_recov_sideload(),
      .o_busy          (),
      .o_fsm_busy      (),
      .o_fsm_err       (),
      .o_fsm_mismatch  ()
  );

  // Reset in the first cycle, free afterwards
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // Vault contents
  logic vault_empty;
  assign vault_empty = (u_vault.root_key_a_r == '0) && (u_vault.root_key_b_r == '0) &&
      !u_vault.root_pending_r && !u_vault.root_valid_r && (u_vault.slot_key_a_r == '0) &&
      (u_vault.slot_key_b_r == '0) && (u_vault.slot_policy_r == '0) &&
      (u_vault.slot_valid_r == '0);

  // Cycles of the flag, saturating past the bound
  localparam int unsigned BOUND = 64;
  logic [6:0] flag_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !zeroize_active) begin
      flag_cycles_r <= '0;
    end else if (flag_cycles_r != 7'(BOUND)) begin
      flag_cycles_r <= flag_cycles_r + 1'b1;
    end
  end

  // Empty from the second flag cycle until the flag drops
  a_empty :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !zeroize_active || zeroize_start ||
      vault_empty);

  // The first flag cycle carries the start pulse
  a_first_cycle :
  assert property (@(posedge i_clk) init_r || !i_rst_n ||
      (zeroize_start == (zeroize_active && (flag_cycles_r == '0))));

  // No sideload key while the flag is set
  a_no_key :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !zeroize_active || (sl_key == '0));

  // Every acknowledge during the flag is an error acknowledge
  a_error_ack :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !zeroize_active ||
      ((sl_ack & ~sl_err) == '0));

  // Every clock runs while the flag is set
  a_clock_on :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !zeroize_active || (cg_en == '1));

  // Requests in flight when the flag falls: waiting or acknowledged in the first cycle
  // after it. The zeroize ends whatever the sideload ports do, so such a request may
  // be served after it.
  logic flag_before_r;
  logic flag_fell;
  logic [NUM_PORTS-1:0] inflight_r;
  logic [NUM_PORTS-1:0] inflight;
  logic inflight_key;

  always_ff @(posedge i_clk) begin
    flag_before_r <= i_rst_n && zeroize_active;
  end

  assign flag_fell = flag_before_r && !zeroize_active;
  assign inflight = inflight_r | ({NUM_PORTS{flag_fell}} &
      (u_vault.u_sideload.pending_r | u_vault.u_sideload.ack_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || zeroize_active) begin
      inflight_r <= '0;
    end else begin
      inflight_r <= inflight & ~sl_ack;
    end
  end

  always_comb begin
    inflight_key = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (inflight[port] && sl_ack[port] && (!sl_err[port] || (sl_key[port] != '0))) begin
        inflight_key = 1'b1;
      end
    end
  end

  // A request in flight at the end of the zeroize gets an error acknowledge without a
  // key: the slots are empty from the flag's second cycle on, and none can be written
  // before every such request is served
  a_inflight_error :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !inflight_key);

  // A derive key that arrives in the first flag cycle, and a full vault before the flag
  logic key_arrives;
  assign key_arrives = u_vault.fsm_a_r[2] && i_key_valid &&
      (i_key_dest == KD_SLOT);

  always_ff @(posedge i_clk) begin
    if (!init_r && i_rst_n) begin
      c_derive_in_first_cycle : cover (zeroize_start && key_arrives &&
          (u_vault.slot_valid_r != '0) && u_vault.root_valid_r);
      c_root_load_in_flag : cover (zeroize_active && !zeroize_start && i_key_valid &&
          (i_key_dest == KD_ROOT));
      c_sideload_in_flag : cover (zeroize_active && (sl_ack != '0));
      c_flag_long : cover (flag_cycles_r == 7'd8);

      // The zeroize ends with two requests waiting, and one is acknowledged after it
      c_inflight_two : cover (flag_fell && ($countones(u_vault.u_sideload.pending_r) >= 2));
      c_inflight_ack : cover (!zeroize_active && (inflight_r & sl_ack) != '0);

      // A zeroize raised by a posted fault alone
      c_fault_flag : cover (zeroize_start && u_alert_pwr.fatal_zeroized_r &&
          (u_alert_pwr.fatal_cause_r == (NUM_FATAL'(1) << FATAL_FAULT)));
    end
  end

endmodule
