// Key vault

module igp_vault
  import igp_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_zeroize,
    input  logic                                    i_key_valid,
    input  logic      [    KEY_W-1:0]               i_key,
    input  key_dest_e                               i_key_dest,
    input  logic                                    i_root_clear,
    input  logic                                    i_root_promote,
    input  logic                                    i_derive_start,
    input  logic      [   SLOT_W-1:0]               i_derive_slot,
    input  logic      [          3:0]               i_derive_parent,
    input  logic      [ POLICY_W-1:0]               i_derive_policy,
    input  logic      [  LABEL_W-1:0]               i_derive_label,
    output status_e                                 o_derive_check,
    output logic                                    o_derive_done,
    output logic                                    o_lane_valid,
    output logic      [   LANE_W-1:0]               o_lane,
    output logic                                    o_lane_last,
    input  logic                                    i_lane_ready,
    input  logic      [NUM_PORTS-1:0]               i_sl_req,
    input  logic      [NUM_PORTS-1:0][  SLOT_W-1:0] i_sl_slot,
    output logic      [NUM_PORTS-1:0]               o_sl_ack,
    output logic      [NUM_PORTS-1:0]               o_sl_err,
    output logic      [NUM_PORTS-1:0][   KEY_W-1:0] o_sl_key,
    output logic                                    o_root_valid,
    output logic      [NUM_SLOTS-1:0]               o_slot_valid,
    output logic      [NUM_SLOTS-1:0]               o_slot_locked,
    output logic      [NUM_SLOTS-1:0][POLICY_W-1:0] o_slot_policy,
    output logic                                    o_recov_sideload,
    output logic                                    o_busy,
    output logic                                    o_fsm_err,
    output logic                                    o_fsm_mismatch
);

  // Control states, one flop each
  typedef enum int unsigned {
    VS_IDLE   = 0,
    VS_STREAM = 1,
    VS_WAIT   = 2
  } vault_state_e;
  localparam int unsigned NUM_VS = 3;
  localparam logic [NUM_VS-1:0] FSM_IDLE = NUM_VS'(1) << VS_IDLE;

  // Derive message: parent key, label, then the policy and slot lane
  localparam int unsigned KEY_LANES = KEY_W / LANE_W;
  localparam int unsigned LABEL_LANES = LABEL_W / LANE_W;
  localparam int unsigned MESSAGE_LANES = KEY_LANES + LABEL_LANES + 1;
  localparam int unsigned LANE_INDEX_W = $clog2(MESSAGE_LANES);
  localparam logic [LANE_INDEX_W-1:0] LAST_LANE = LANE_INDEX_W'(MESSAGE_LANES - 1);
  localparam int unsigned KEY_INDEX_W = $clog2(KEY_LANES);
  localparam int unsigned LABEL_INDEX_W = $clog2(LABEL_LANES);

  logic [NUM_VS-1:0] fsm_a_r;
  logic [NUM_VS-1:0] fsm_a_nxt;
  logic [NUM_VS-1:0] fsm_b_r;
  logic [NUM_VS-1:0] fsm_b_nxt;

  logic [KEY_W-1:0] root_key_r;
  logic root_pending_r;
  logic root_valid_r;
  logic [NUM_SLOTS-1:0][KEY_W-1:0] slot_key_r;
  policy_t [NUM_SLOTS-1:0] slot_policy_r;
  logic [NUM_SLOTS-1:0] slot_valid_r;

  logic [SLOT_W-1:0] derive_slot_r;
  logic [SLOT_W-1:0] derive_slot_nxt;
  logic [POLICY_W-1:0] derive_policy_r;
  logic [POLICY_W-1:0] derive_policy_nxt;
  logic [3:0] derive_parent_r;
  logic [3:0] derive_parent_nxt;
  logic [LANE_INDEX_W-1:0] lane_index_r;
  logic [LANE_INDEX_W-1:0] lane_index_nxt;

  logic root_load;
  logic slot_key_arrives;
  logic [NUM_SLOTS-1:0] slot_write;
  logic [NUM_SLOTS-1:0] slot_locked;
  logic lane_move;
  logic [KEY_W-1:0] parent_key;
  logic [LANE_W-1:0] lane_value;
  logic [LABEL_INDEX_W-1:0] label_index;
  logic sideload_busy;

  logic dest_locked;
  logic parent_exportable;
  logic parent_is_slot;
  logic parent_bad;

  // Next control state of one copy
  function automatic logic [NUM_VS-1:0] next_state(input logic [NUM_VS-1:0] state,
                                                   input logic start, input logic last_lane,
                                                   input logic key_arrives, input logic zeroize);
    logic [NUM_VS-1:0] next;
    next = '0;
    if (state[VS_IDLE] && start) begin
      next[VS_STREAM] = 1'b1;
    end else if (state[VS_IDLE]) begin
      next[VS_IDLE] = 1'b1;
    end
    if (state[VS_STREAM] && last_lane) begin
      next[VS_WAIT] = 1'b1;
    end else if (state[VS_STREAM]) begin
      next[VS_STREAM] = 1'b1;
    end
    if (state[VS_WAIT] && key_arrives) begin
      next[VS_IDLE] = 1'b1;
    end else if (state[VS_WAIT]) begin
      next[VS_WAIT] = 1'b1;
    end
    if (zeroize) begin
      next = FSM_IDLE;
    end
    return next;
  endfunction

  // Two copies of the control state, compared every cycle
  assign fsm_a_nxt = next_state(
      fsm_a_r,
      i_derive_start,
      i_lane_ready && (lane_index_r == LAST_LANE),
      slot_key_arrives,
      i_zeroize
  );
  assign fsm_b_nxt = next_state(
      fsm_b_r,
      i_derive_start,
      i_lane_ready && (lane_index_r == LAST_LANE),
      slot_key_arrives,
      i_zeroize
  );

  igp_flop #(
      .WIDTH      (NUM_VS),
      .RESET_VALUE(FSM_IDLE)
  ) u_fsm_a (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (fsm_a_nxt),
      .o_q    (fsm_a_r)
  );

  igp_flop #(
      .WIDTH      (NUM_VS),
      .RESET_VALUE(FSM_IDLE)
  ) u_fsm_b (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (fsm_b_nxt),
      .o_q    (fsm_b_r)
  );

  assign o_fsm_err = !$onehot(fsm_a_r) || !$onehot(fsm_b_r);
  assign o_fsm_mismatch = (fsm_a_r != fsm_b_r);

  // Key bus loads, none during a zeroize
  assign root_load = i_key_valid && (i_key_dest == KD_ROOT) && !i_zeroize;
  assign slot_key_arrives = fsm_a_r[VS_WAIT] && i_key_valid && (i_key_dest == KD_SLOT) &&
      !i_zeroize;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_locked[slot] = slot_valid_r[slot] && slot_policy_r[slot].lock;
      slot_write[slot] = slot_key_arrives && (derive_slot_r == SLOT_W'(slot)) && !slot_locked[slot];
    end
  end

  // Hold the root key, cleared directly by a zeroize
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_zeroize) begin
      root_key_r <= '0;
      root_pending_r <= 1'b0;
      root_valid_r <= 1'b0;
    end else if (i_root_clear) begin
      root_key_r <= '0;
      root_pending_r <= 1'b0;
      root_valid_r <= 1'b0;
    end else if (root_load) begin
      root_key_r <= i_key;
      root_pending_r <= 1'b1;
      root_valid_r <= 1'b0;
    end else if (i_root_promote && root_pending_r) begin
      root_pending_r <= 1'b0;
      root_valid_r   <= 1'b1;
    end
  end

  // Write key, policy and valid bit of a slot together, cleared directly by a zeroize
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_zeroize) begin
      slot_key_r <= '0;
      slot_policy_r <= '0;
      slot_valid_r <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (slot_write[slot]) begin
          slot_key_r[slot] <= i_key;
          slot_policy_r[slot] <= derive_policy_r;
          slot_valid_r[slot] <= 1'b1;
        end
      end
    end
  end

  // Check a derive request against the vault
  assign dest_locked = slot_locked[i_derive_slot];
  assign parent_exportable = slot_policy_r[i_derive_parent[SLOT_W-1:0]].exportable;
  assign parent_is_slot = (i_derive_parent < PARENT_ROOT);
  assign parent_bad = parent_is_slot ? (!slot_valid_r[i_derive_parent[SLOT_W-1:0]] ||
      parent_exportable || (i_derive_parent[SLOT_W-1:0] == i_derive_slot)) :
      (i_derive_parent != PARENT_ROOT);

  always_comb begin
    if (dest_locked) begin
      o_derive_check = ST_ERR_SLOT_LOCKED;
    end else if (parent_bad) begin
      o_derive_check = ST_ERR_PARENT;
    end else if ((i_derive_parent == PARENT_ROOT) && !root_valid_r) begin
      o_derive_check = ST_ERR_NO_ROOT;
    end else begin
      o_derive_check = ST_OK;
    end
  end

  // Latch the destination at the start and count the streamed lanes
  assign lane_move = fsm_a_r[VS_STREAM] && i_lane_ready;

  always_comb begin
    derive_slot_nxt = derive_slot_r;
    derive_policy_nxt = derive_policy_r;
    derive_parent_nxt = derive_parent_r;
    lane_index_nxt = lane_index_r;
    if (fsm_a_r[VS_IDLE] && i_derive_start) begin
      derive_slot_nxt = i_derive_slot;
      derive_policy_nxt = i_derive_policy;
      derive_parent_nxt = i_derive_parent;
      lane_index_nxt = '0;
    end else if (lane_move) begin
      lane_index_nxt = (lane_index_r == LAST_LANE) ? '0 : lane_index_r + 1'b1;
    end
    if (i_zeroize) begin
      lane_index_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      derive_slot_r <= '0;
      derive_policy_r <= '0;
      derive_parent_r <= '0;
      lane_index_r <= '0;
    end else begin
      derive_slot_r <= derive_slot_nxt;
      derive_policy_r <= derive_policy_nxt;
      derive_parent_r <= derive_parent_nxt;
      lane_index_r <= lane_index_nxt;
    end
  end

  // Select the derive lane
  assign label_index = LABEL_INDEX_W'(lane_index_r - LANE_INDEX_W'(KEY_LANES));
  assign parent_key = (derive_parent_r == PARENT_ROOT) ? root_key_r :
      slot_key_r[derive_parent_r[SLOT_W-1:0]];

  always_comb begin
    if (lane_index_r < LANE_INDEX_W'(KEY_LANES)) begin
      lane_value = parent_key[LANE_W*lane_index_r[KEY_INDEX_W-1:0]+:LANE_W];
    end else if (lane_index_r < LAST_LANE) begin
      lane_value = i_derive_label[LANE_W*label_index+:LANE_W];
    end else begin
      lane_value = LANE_W'({5'b0, derive_slot_r, 4'b0, derive_policy_r});
    end
  end

  assign o_lane_valid = fsm_a_r[VS_STREAM];
  assign o_lane = o_lane_valid ? lane_value : '0;
  assign o_lane_last = o_lane_valid && (lane_index_r == LAST_LANE);
  assign o_derive_done = slot_key_arrives;

  // Sideload ports
  igp_vault_sideload u_sideload (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_zeroize    (i_zeroize),
      .i_sl_req     (i_sl_req),
      .i_sl_slot    (i_sl_slot),
      .i_slot_valid (slot_valid_r),
      .i_slot_policy(slot_policy_r),
      .i_slot_key   (slot_key_r),
      .o_sl_ack     (o_sl_ack),
      .o_sl_err     (o_sl_err),
      .o_sl_key     (o_sl_key),
      .o_recov      (o_recov_sideload),
      .o_busy       (sideload_busy)
  );

  // Status
  assign o_root_valid  = root_valid_r;
  assign o_slot_valid  = slot_valid_r;
  assign o_slot_locked = slot_locked;
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      o_slot_policy[slot] = slot_valid_r[slot] ? slot_policy_r[slot] : '0;
    end
  end
  assign o_busy = !fsm_a_r[VS_IDLE] || sideload_busy;

`ifndef SYNTHESIS
  localparam int unsigned SLOT_BITS = 1 + POLICY_W + KEY_W;

  logic [NUM_SLOTS-1:0][SLOT_BITS-1:0] slot_contents;
  logic vault_empty;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_contents[slot] = {slot_valid_r[slot], slot_policy_r[slot], slot_key_r[slot]};
    end
  end
  assign vault_empty = (root_key_r == '0) && !root_pending_r && !root_valid_r &&
      (slot_contents == '0);

  // At most one acknowledge per cycle
  a_one_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_sl_ack));

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_check
    // Key zero without an acknowledge
    a_key_on_ack :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !o_sl_ack[port] |-> (o_sl_key[port] == '0));

    // The acknowledged port had a request
    a_ack_had_req :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sl_ack[port] |-> $past(
        i_sl_req[port]
    ));
  end

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot_check
    // During a zeroize a slot changes only to empty
    a_zeroize_only_empties :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_zeroize |=> (slot_contents[slot] == '0) || $stable(
        slot_contents[slot]
    ));

    // A locked slot keeps its contents
    a_locked_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (slot_locked[slot] && !i_zeroize) |=> $stable(
        slot_contents[slot]
    ));
  end

  // Empty from the cycle after a zeroize rises, for as long as it is high
  a_zeroize_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(i_zeroize) |=> vault_empty);

  a_zeroize_stays_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_zeroize |=> vault_empty);

  // The derive stream holds a lane until it is taken
  a_lane_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_zeroize)
        (o_lane_valid && !i_lane_ready) |=> (o_lane_valid && $stable(
      o_lane
  )));

  // No sideload key leaves the vault during a zeroize, and every acknowledge is an error
  a_no_key_in_zeroize :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_zeroize |-> (o_sl_key == '0));
  a_error_in_zeroize :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_zeroize |-> ((o_sl_ack & ~o_sl_err) == '0));
`endif

endmodule
