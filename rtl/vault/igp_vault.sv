// Key vault

module igp_vault
  import igp_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_zeroize,
    input  logic                                    i_key_valid,
    input  logic      [    KEY_W-1:0]               i_key_a,
    input  logic      [    KEY_W-1:0]               i_key_b,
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
    input  logic                                    i_root_stream,
    output logic                                    o_root_stream_done,
    output logic                                    o_lane_valid,
    output logic      [   LANE_W-1:0]               o_lane_a,
    output logic      [   LANE_W-1:0]               o_lane_b,
    output logic                                    o_lane_last,
    input  logic                                    i_lane_ready,
    input  logic      [REFRESH_W-1:0]               i_refresh,
    input  logic                                    i_refresh_valid,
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
    output logic                                    o_fsm_busy,
    output logic                                    o_fsm_err,
    output logic                                    o_fsm_mismatch
);

  // Control states, one flop each
  typedef enum int unsigned {
    VS_IDLE   = 0,
    VS_STREAM = 1,
    VS_WAIT   = 2,
    VS_ROOT   = 3
  } vault_state_e;
  localparam int unsigned NUM_VS = 4;
  localparam logic [NUM_VS-1:0] FSM_IDLE = NUM_VS'(1) << VS_IDLE;

  // Derive message: parent key, label, then the policy and slot lane
  localparam int unsigned KEY_LANES = KEY_W / LANE_W;
  localparam int unsigned LABEL_LANES = LABEL_W / LANE_W;
  localparam int unsigned MESSAGE_LANES = KEY_LANES + LABEL_LANES + 1;
  localparam int unsigned LANE_INDEX_W = $clog2(MESSAGE_LANES + 1);
  localparam logic [LANE_INDEX_W-1:0] LAST_LANE = LANE_INDEX_W'(MESSAGE_LANES - 1);
  localparam logic [LANE_INDEX_W-1:0] END_LANE = LANE_INDEX_W'(MESSAGE_LANES);
  localparam int unsigned KEY_INDEX_W = $clog2(KEY_LANES);
  localparam int unsigned LABEL_INDEX_W = $clog2(LABEL_LANES);
  localparam logic [LANE_INDEX_W-1:0] ROOT_END_LANE = LANE_INDEX_W'(KEY_LANES);

  logic [NUM_VS-1:0] fsm_a_r;
  logic [NUM_VS-1:0] fsm_a_nxt;
  logic [NUM_VS-1:0] fsm_b_r;
  logic [NUM_VS-1:0] fsm_b_nxt;

  // Root and slot keys, each in two shares
  logic [KEY_W-1:0] root_key_a_r;
  logic [KEY_W-1:0] root_key_b_r;
  logic root_pending_r;
  logic root_valid_r;
  logic [NUM_SLOTS-1:0][KEY_W-1:0] slot_key_a_r;
  logic [NUM_SLOTS-1:0][KEY_W-1:0] slot_key_a_nxt;
  logic [NUM_SLOTS-1:0][KEY_W-1:0] slot_key_b_r;
  logic [NUM_SLOTS-1:0][KEY_W-1:0] slot_key_b_nxt;
  policy_t [NUM_SLOTS-1:0] slot_policy_r;
  policy_t [NUM_SLOTS-1:0] slot_policy_nxt;
  logic [NUM_SLOTS-1:0] slot_valid_r;
  logic [NUM_SLOTS-1:0] slot_valid_nxt;

  logic [SLOT_W-1:0] derive_slot_r;
  logic [SLOT_W-1:0] derive_slot_nxt;
  logic [POLICY_W-1:0] derive_policy_r;
  logic [POLICY_W-1:0] derive_policy_nxt;
  logic [3:0] derive_parent_r;
  logic [3:0] derive_parent_nxt;
  logic [LANE_INDEX_W-1:0] lane_index_r;
  logic [LANE_INDEX_W-1:0] lane_index_nxt;

  // Derive lane registers
  logic [LANE_W-1:0] lane_a_r;
  logic [LANE_W-1:0] lane_a_nxt;
  logic [LANE_W-1:0] lane_b_r;
  logic [LANE_W-1:0] lane_b_nxt;
  logic lane_valid_r;
  logic lane_valid_nxt;
  logic lane_last_r;
  logic lane_last_nxt;
  logic root_done_r;
  logic root_done_nxt;

  logic root_load;
  logic slot_key_arrives;
  logic [NUM_SLOTS-1:0] slot_write;
  logic [NUM_SLOTS-1:0] slot_locked;
  logic lane_load;
  logic lane_pop;
  logic root_last;
  logic key_lane;
  logic [KEY_W-1:0] parent_key_a;
  logic [KEY_W-1:0] parent_key_b;
  logic [LANE_W-1:0] value_a;
  logic [LANE_W-1:0] value_b;
  logic [LABEL_INDEX_W-1:0] label_index;
  logic sideload_busy;

  logic dest_locked;
  logic parent_exportable;
  logic parent_is_slot;
  logic parent_bad;

  // Next control state of one copy
  function automatic logic [NUM_VS-1:0] next_state(input logic [NUM_VS-1:0] state,
                                                   input logic start, input logic last_lane,
                                                   input logic key_arrives, input logic root_start,
                                                   input logic root_last_lane, input logic zeroize);
    logic [NUM_VS-1:0] next;
    next = '0;
    if (state[VS_IDLE] && start) begin
      next[VS_STREAM] = 1'b1;
    end else if (state[VS_IDLE] && root_start) begin
      next[VS_ROOT] = 1'b1;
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
    if (state[VS_ROOT] && root_last_lane) begin
      next[VS_IDLE] = 1'b1;
    end else if (state[VS_ROOT]) begin
      next[VS_ROOT] = 1'b1;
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
      lane_pop && lane_last_r,
      slot_key_arrives,
      i_root_stream,
      root_last,
      i_zeroize
  );
  assign fsm_b_nxt = next_state(
      fsm_b_r,
      i_derive_start,
      lane_pop && lane_last_r,
      slot_key_arrives,
      i_root_stream,
      root_last,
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

  // Hold the root key shares, cleared directly by a zeroize
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_zeroize) begin
      root_key_a_r   <= '0;
      root_key_b_r   <= '0;
      root_pending_r <= 1'b0;
      root_valid_r   <= 1'b0;
    end else if (i_root_clear) begin
      root_key_a_r   <= '0;
      root_key_b_r   <= '0;
      root_pending_r <= 1'b0;
      root_valid_r   <= 1'b0;
    end else if (root_load) begin
      root_key_a_r   <= i_key_a;
      root_key_b_r   <= i_key_b;
      root_pending_r <= 1'b1;
      root_valid_r   <= 1'b0;
    end else if (i_root_promote && root_pending_r) begin
      root_pending_r <= 1'b0;
      root_valid_r   <= 1'b1;
    end
  end

  // Write key shares, policy and valid bit of a slot together, cleared by a zeroize
  always_comb begin
    slot_key_a_nxt  = slot_key_a_r;
    slot_key_b_nxt  = slot_key_b_r;
    slot_policy_nxt = slot_policy_r;
    slot_valid_nxt  = slot_valid_r;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (slot_write[slot]) begin
        slot_key_a_nxt[slot]  = i_key_a;
        slot_key_b_nxt[slot]  = i_key_b;
        slot_policy_nxt[slot] = derive_policy_r;
        slot_valid_nxt[slot]  = 1'b1;
      end
    end
    if (i_zeroize) begin
      slot_key_a_nxt  = '0;
      slot_key_b_nxt  = '0;
      slot_policy_nxt = '0;
      slot_valid_nxt  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_key_a_r  <= '0;
      slot_key_b_r  <= '0;
      slot_policy_r <= '0;
      slot_valid_r  <= '0;
    end else begin
      slot_key_a_r  <= slot_key_a_nxt;
      slot_key_b_r  <= slot_key_b_nxt;
      slot_policy_r <= slot_policy_nxt;
      slot_valid_r  <= slot_valid_nxt;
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

  // Latch the destination at the start and count the loaded lanes. A root stream takes
  // the parent key path with the root as parent and stops after the key lanes.
  assign lane_pop = lane_valid_r && i_lane_ready;
  assign lane_load = ((fsm_a_r[VS_STREAM] && (lane_index_r != END_LANE)) ||
      (fsm_a_r[VS_ROOT] && (lane_index_r != ROOT_END_LANE))) && (!lane_valid_r || lane_pop) &&
      i_refresh_valid;
  assign root_last = fsm_a_r[VS_ROOT] && lane_pop && (lane_index_r == ROOT_END_LANE);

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
    end else if (fsm_a_r[VS_IDLE] && i_root_stream) begin
      derive_parent_nxt = PARENT_ROOT;
      lane_index_nxt = '0;
    end else if (lane_load) begin
      lane_index_nxt = lane_index_r + 1'b1;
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

  // Select the derive lane: parent key shares, then the public label and policy lanes
  assign label_index = LABEL_INDEX_W'(lane_index_r - LANE_INDEX_W'(KEY_LANES));
  assign key_lane = (lane_index_r < LANE_INDEX_W'(KEY_LANES));
  assign parent_key_a = (derive_parent_r == PARENT_ROOT) ? root_key_a_r :
      slot_key_a_r[derive_parent_r[SLOT_W-1:0]];
  assign parent_key_b = (derive_parent_r == PARENT_ROOT) ? root_key_b_r :
      slot_key_b_r[derive_parent_r[SLOT_W-1:0]];

  always_comb begin
    value_b = '0;
    if (key_lane) begin
      value_a = parent_key_a[LANE_W*lane_index_r[KEY_INDEX_W-1:0]+:LANE_W];
      value_b = parent_key_b[LANE_W*lane_index_r[KEY_INDEX_W-1:0]+:LANE_W];
    end else if (lane_index_r < LAST_LANE) begin
      value_a = i_derive_label[LANE_W*label_index+:LANE_W];
    end else begin
      value_a = LANE_W'({5'b0, derive_slot_r, 4'b0, derive_policy_r});
    end
  end

  // Load a lane when the register empties. A parent key lane takes the same fresh word
  // in both shares, because the stored shares stay fixed from one derive to the next.
  always_comb begin
    lane_a_nxt = lane_a_r;
    lane_b_nxt = lane_b_r;
    lane_valid_nxt = lane_valid_r;
    lane_last_nxt = lane_last_r;
    if (lane_pop) begin
      lane_valid_nxt = 1'b0;
      lane_last_nxt  = 1'b0;
    end
    if (lane_load) begin
      lane_a_nxt = key_lane ? (value_a ^ i_refresh) : value_a;
      lane_b_nxt = key_lane ? (value_b ^ i_refresh) : '0;
      lane_valid_nxt = 1'b1;
      lane_last_nxt = (lane_index_r == LAST_LANE);
    end

    // Zero the lane register after the last root lane, which would otherwise stay there
    // until the next derive
    if (root_last) begin
      lane_a_nxt = '0;
      lane_b_nxt = '0;
    end
  end

  assign root_done_nxt = root_last && !i_zeroize;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_zeroize) begin
      lane_a_r <= '0;
      lane_b_r <= '0;
      lane_valid_r <= 1'b0;
      lane_last_r <= 1'b0;
      root_done_r <= 1'b0;
    end else begin
      lane_a_r <= lane_a_nxt;
      lane_b_r <= lane_b_nxt;
      lane_valid_r <= lane_valid_nxt;
      lane_last_r <= lane_last_nxt;
      root_done_r <= root_done_nxt;
    end
  end

  assign o_lane_valid = lane_valid_r;
  assign o_lane_a = lane_a_r;
  assign o_lane_b = lane_b_r;
  assign o_lane_last = lane_valid_r && lane_last_r;
  assign o_derive_done = slot_key_arrives;
  assign o_root_stream_done = root_done_r;

  // Sideload ports
  igp_vault_sideload u_sideload (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_zeroize    (i_zeroize),
      .i_sl_req     (i_sl_req),
      .i_sl_slot    (i_sl_slot),
      .i_next_valid (slot_valid_nxt),
      .i_next_policy(slot_policy_nxt),
      .i_next_key_a (slot_key_a_nxt),
      .i_next_key_b (slot_key_b_nxt),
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
  // The clock runs for the sideload ports as well, but the dispatcher waits for the
  // control state alone, so sideload traffic never holds the end of a zeroize
  assign o_busy = !fsm_a_r[VS_IDLE] || sideload_busy;
  assign o_fsm_busy = !fsm_a_r[VS_IDLE];

`ifndef SYNTHESIS
  // Antecedents that span an edge also check the reset, because a reset held low for one
  // edge only has risen again before the assertions run at that edge
  localparam int unsigned SLOT_BITS = 1 + POLICY_W + 2 * KEY_W;

  logic [NUM_SLOTS-1:0][SLOT_BITS-1:0] slot_contents;
  logic shares_zero;
  logic vault_empty;
  logic [2*KEY_W+1:0] root_contents;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_contents[slot] = {
        slot_valid_r[slot], slot_policy_r[slot], slot_key_a_r[slot], slot_key_b_r[slot]
      };
    end
  end
  assign shares_zero = (root_key_a_r == '0) && (root_key_b_r == '0) && (slot_key_a_r == '0) &&
      (slot_key_b_r == '0) && (lane_a_r == '0) && (lane_b_r == '0);
  assign root_contents = {root_key_a_r, root_key_b_r, root_pending_r, root_valid_r};
  assign vault_empty = shares_zero && !root_pending_r && !root_valid_r && (slot_contents == '0);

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
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_sl_ack[port] |-> $past(
        i_sl_req[port]
    ));
  end

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot_check
    // During a zeroize a slot changes only to empty
    a_zeroize_only_empties :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && i_zeroize |=> (slot_contents[slot] == '0) || $stable(
        slot_contents[slot]
    ));

    // A locked slot keeps its contents
    a_locked_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && (slot_locked[slot] && !i_zeroize) |=> $stable(
        slot_contents[slot]
    ));
  end

  // Empty from the cycle after a zeroize rises, for as long as it is high
  a_zeroize_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && $rose(
      i_zeroize
  ) |=> vault_empty);

  a_zeroize_stays_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_zeroize |=> vault_empty);

  // Both shares of every key and lane are zero in the cycle after the zeroize clear
  a_zeroize_shares :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_zeroize |=> shares_zero);

  // The derive stream holds a lane until it is taken
  a_lane_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_zeroize)
      i_rst_n && !i_zeroize && (o_lane_valid && !i_lane_ready) |=> o_lane_valid && $stable(
      o_lane_a
  ) && $stable(
      o_lane_b
  ) && $stable(
      o_lane_last
  ));

  // The lane registers load only in a cycle with a fresh refresh word
  a_lane_load_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && !i_zeroize && !i_refresh_valid |=> $stable(
      lane_a_r
  ) && $stable(
      lane_b_r
  ));

  // Label and policy lanes are public, with share B zero
  a_public_lane_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_valid_r && (lane_index_r > LANE_INDEX_W'(KEY_LANES)) |-> (lane_b_r == '0));

  // The stream ends only after every lane was loaded, and lanes move only while streaming
  a_stream_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_pop && lane_last_r |-> (lane_index_r == END_LANE));
  a_lane_in_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_valid_r |-> fsm_a_r[VS_STREAM] || fsm_a_r[VS_ROOT]);

  // A root stream starts only from idle, alone, and with a valid root key
  a_root_stream_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_root_stream |-> fsm_a_r[VS_IDLE] && !i_derive_start && root_valid_r);

  // A root stream keeps the root and every slot and carries no last flag
  a_root_stream_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && fsm_a_r[VS_ROOT] && !i_zeroize |=> $stable(
      root_contents
  ) && $stable(
      slot_contents
  ));
  a_root_stream_no_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fsm_a_r[VS_ROOT] |-> !o_lane_last);

  // Root stream done follows the fourth lane, with the lane register empty
  a_root_stream_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_root_stream_done |-> fsm_a_r[VS_IDLE] && (lane_index_r == ROOT_END_LANE) &&
      !lane_valid_r && (lane_a_r == '0) && (lane_b_r == '0));
  a_root_stream_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_root_stream_done |=> !o_root_stream_done);

  // No sideload key leaves the vault during a zeroize, and every acknowledge is an error
  a_no_key_in_zeroize :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_zeroize |-> (o_sl_key == '0));
  a_error_in_zeroize :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_zeroize |-> ((o_sl_ack & ~o_sl_err) == '0));
`endif

endmodule
