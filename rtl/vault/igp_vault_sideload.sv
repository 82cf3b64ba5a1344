// Vault sideload ports

module igp_vault_sideload
  import igp_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_zeroize,
    input  logic    [NUM_PORTS-1:0]             i_sl_req,
    input  logic    [NUM_PORTS-1:0][SLOT_W-1:0] i_sl_slot,
    input  logic    [NUM_SLOTS-1:0]             i_next_valid,
    input  policy_t [NUM_SLOTS-1:0]             i_next_policy,
    input  logic    [NUM_SLOTS-1:0][ KEY_W-1:0] i_next_key_a,
    input  logic    [NUM_SLOTS-1:0][ KEY_W-1:0] i_next_key_b,
    output logic    [NUM_PORTS-1:0]             o_sl_ack,
    output logic    [NUM_PORTS-1:0]             o_sl_err,
    output logic    [NUM_PORTS-1:0][ KEY_W-1:0] o_sl_key,
    output logic                                o_recov,
    output logic                                o_busy
);

  localparam int unsigned PORT_W = $clog2(NUM_PORTS);
  localparam logic [PORT_W-1:0] LAST_PORT = PORT_W'(NUM_PORTS - 1);

  logic [NUM_PORTS-1:0] pending_r;
  logic [NUM_PORTS-1:0] pending_nxt;
  logic [NUM_PORTS-1:0] ack_r;
  logic [NUM_PORTS-1:0] ack_nxt;
  logic [NUM_PORTS-1:0] after_ack_r;
  logic [NUM_PORTS-1:0] after_ack_nxt;
  logic [PORT_W-1:0] ack_port_r;
  logic [PORT_W-1:0] ack_port_nxt;
  logic [PORT_W-1:0] last_port_r;
  logic [PORT_W-1:0] last_port_nxt;
  logic [NUM_PORTS-1:0][SLOT_W-1:0] slot_r;

  // Acknowledge key, the one register where the two key shares meet
  logic ack_allowed_r;
  logic ack_allowed_nxt;
  logic [KEY_W-1:0] ack_key_r;
  logic [KEY_W-1:0] ack_key_nxt;
  (* keep, igp_share_gate = "ack_allowed_nxt" *) logic [KEY_W-1:0] ack_share_a;
  (* keep, igp_share_gate = "ack_allowed_nxt" *) logic [KEY_W-1:0] ack_share_b;

  logic [NUM_PORTS-1:0] capture;
  logic [NUM_PORTS-1:0] grant;
  logic grant_any;
  logic [PORT_W-1:0] grant_port;
  logic [SLOT_W-1:0] grant_slot;
  logic grant_exportable;
  logic [PORT_W-1:0] grant_bound_port;
  logic allowed;

  // Capture new requests. A port is masked in its acknowledge cycle and the cycle
  // after, because the engine lowers its request only in the cycle after the acknowledge
  assign capture = i_sl_req & ~pending_r & ~ack_r & ~after_ack_r;

  // Round robin from the port after the one served last
  logic [PORT_W-1:0] candidate;

  always_comb begin
    candidate = '0;
    grant = '0;
    grant_any = 1'b0;
    grant_port = last_port_r;
    for (int offset = 1; offset <= NUM_PORTS; offset++) begin
      candidate = last_port_r + PORT_W'(offset);
      if (!grant_any && pending_r[candidate]) begin
        grant_any  = 1'b1;
        grant_port = candidate;
      end
    end
    grant[grant_port] = grant_any;
  end

  always_comb begin
    pending_nxt = (pending_r & ~grant) | capture;
    ack_nxt = grant;
    after_ack_nxt = ack_r;
    ack_port_nxt = grant_port;
    last_port_nxt = grant_any ? grant_port : last_port_r;
  end

  // Judge a grant against the slot as it will be in the acknowledge cycle, and combine
  // the key shares only for a grant that passes. The requested slot comes from its
  // register, so the port's input delay stays out of the key mux.
  assign grant_slot = slot_r[grant_port];
  assign grant_exportable = i_next_policy[grant_slot].exportable;
  assign grant_bound_port = i_next_policy[grant_slot].port;

  assign ack_allowed_nxt = grant_any && i_next_valid[grant_slot] && grant_exportable &&
      (grant_bound_port == grant_port);

  // Gate each share before the XOR, so the plain key forms on no net until a grant
  // passes
  assign ack_share_a = {KEY_W{ack_allowed_nxt}} & i_next_key_a[grant_slot];
  assign ack_share_b = {KEY_W{ack_allowed_nxt}} & i_next_key_b[grant_slot];
  assign ack_key_nxt = ack_share_a ^ ack_share_b;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      ack_r <= '0;
      after_ack_r <= '0;
      ack_port_r <= '0;
      last_port_r <= LAST_PORT;
    end else begin
      pending_r <= pending_nxt;
      ack_r <= ack_nxt;
      after_ack_r <= after_ack_nxt;
      ack_port_r <= ack_port_nxt;
      last_port_r <= last_port_nxt;
    end
  end

  // Take each port's slot with its request. The engine holds both until the acknowledge.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (capture[port]) begin
          slot_r[port] <= i_sl_slot[port];
        end
      end
    end
  end

  // Clear the acknowledge key directly with a zeroize
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_zeroize) begin
      ack_allowed_r <= 1'b0;
      ack_key_r <= '0;
    end else begin
      ack_allowed_r <= ack_allowed_nxt;
      ack_key_r <= ack_key_nxt;
    end
  end

  // Serve the key in the acknowledge cycle, unless a zeroize runs
  assign allowed = ack_allowed_r && !i_zeroize;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      o_sl_key[port] = (ack_r[port] && allowed) ? ack_key_r : '0;
    end
  end

  assign o_sl_ack = ack_r;
  assign o_sl_err = ack_r & {NUM_PORTS{!allowed}};
  assign o_recov  = (|ack_r) && !allowed;
  assign o_busy   = (|pending_r) || (|ack_r) || (|after_ack_r);

`ifndef SYNTHESIS
  // One acknowledge per cycle, for the port it names
  a_one_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(ack_r));

  a_ack_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|ack_r) |-> ack_r[ack_port_r]);

  // A port is never both waiting and acknowledged
  a_pending_or_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pending_r & ack_r) == '0);

  // A zeroize leaves no served acknowledge and no key for the next cycle
  a_zeroize_no_ack_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_zeroize |=> !ack_allowed_r && (ack_key_r == '0));

  // The acknowledge key is zero outside an acknowledge that is served
  a_ack_key_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((|ack_r) && ack_allowed_r) |-> (ack_key_r == '0));

  // The engine holds its slot while its request waits, so the taken slot is the one
  // on the port
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_slot_check
    a_slot_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pending_r[port] |-> (i_sl_slot[port] == slot_r[port]));
  end

  // A held request is acknowledged within five cycles of its first cycle, after at most
  // three acknowledges of other ports. The count restarts when the request drops.
  localparam int unsigned MAX_WAIT = NUM_PORTS + 1;
  localparam int unsigned MAX_OTHERS = NUM_PORTS - 1;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_wait_check
    logic [3:0] wait_r;
    logic [3:0] others_r;
    logic served_r;
    logic open;

    assign open = i_sl_req[port] && !served_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_sl_req[port]) begin
        wait_r   <= '0;
        others_r <= '0;
        served_r <= 1'b0;
      end else begin
        if (ack_r[port]) begin
          served_r <= 1'b1;
        end
        if (open && !ack_r[port]) begin
          wait_r   <= wait_r + 1'b1;
          others_r <= others_r + 4'(|(ack_r & ~(NUM_PORTS'(1) << port)));
        end
      end
    end

    // A lone request is acknowledged in its third cycle
    a_lone_ack :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && open && (wait_r == 4'd2) && $past(
        pending_r == (NUM_PORTS'(1) << port)
    ) |-> ack_r[port]);

    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        open |-> (wait_r <= 4'(MAX_WAIT)) && (others_r <= 4'(MAX_OTHERS)));
  end
`endif

endmodule
