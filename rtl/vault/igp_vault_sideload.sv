// Vault sideload ports

module igp_vault_sideload
  import igp_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_zeroize,
    input  logic    [NUM_PORTS-1:0]             i_sl_req,
    input  logic    [NUM_PORTS-1:0][SLOT_W-1:0] i_sl_slot,
    input  logic    [NUM_SLOTS-1:0]             i_slot_valid,
    input  policy_t [NUM_SLOTS-1:0]             i_slot_policy,
    input  logic    [NUM_SLOTS-1:0][ KEY_W-1:0] i_slot_key,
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
  logic [SLOT_W-1:0] ack_slot_r;
  logic [SLOT_W-1:0] ack_slot_nxt;
  logic [PORT_W-1:0] last_port_r;
  logic [PORT_W-1:0] last_port_nxt;

  logic [NUM_PORTS-1:0] capture;
  logic [NUM_PORTS-1:0] grant;
  logic grant_any;
  logic [PORT_W-1:0] grant_port;
  logic ack_exportable;
  logic [PORT_W-1:0] ack_bound_port;
  logic allowed;
  logic [KEY_W-1:0] ack_key;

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
    ack_slot_nxt = i_sl_slot[grant_port];
    last_port_nxt = grant_any ? grant_port : last_port_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      ack_r <= '0;
      after_ack_r <= '0;
      ack_port_r <= '0;
      ack_slot_r <= '0;
      last_port_r <= LAST_PORT;
    end else begin
      pending_r <= pending_nxt;
      ack_r <= ack_nxt;
      after_ack_r <= after_ack_nxt;
      ack_port_r <= ack_port_nxt;
      ack_slot_r <= ack_slot_nxt;
      last_port_r <= last_port_nxt;
    end
  end

  // Judge the request against the slot as it is in the acknowledge cycle
  assign ack_exportable = i_slot_policy[ack_slot_r].exportable;
  assign ack_bound_port = i_slot_policy[ack_slot_r].port;
  assign allowed = !i_zeroize && i_slot_valid[ack_slot_r] && ack_exportable &&
      (ack_bound_port == ack_port_r);
  assign ack_key = allowed ? i_slot_key[ack_slot_r] : '0;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      o_sl_key[port] = ack_r[port] ? ack_key : '0;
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
    assert property (@(posedge i_clk) disable iff (!i_rst_n) open && (wait_r == 4'd2) && $past(
        pending_r == (NUM_PORTS'(1) << port)
    ) |-> ack_r[port]);

    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        open |-> (wait_r <= 4'(MAX_WAIT)) && (others_r <= 4'(MAX_OTHERS)));
  end
`endif

endmodule
