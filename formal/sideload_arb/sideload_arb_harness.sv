// Sideload arbiter proof

module sideload_arb_harness
  import igp_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic                                i_zeroize,
    input logic    [NUM_PORTS-1:0]             i_sl_req,
    input logic    [NUM_PORTS-1:0][SLOT_W-1:0] i_sl_slot,
    input logic    [NUM_SLOTS-1:0]             i_next_valid,
    input policy_t [NUM_SLOTS-1:0]             i_next_policy,
    input logic    [NUM_SLOTS-1:0][ KEY_W-1:0] i_next_key_a,
    input logic    [NUM_SLOTS-1:0][ KEY_W-1:0] i_next_key_b
);

  // Other acknowledges a request may wait for, and the cycles from request to acknowledge
  localparam int unsigned MAX_OTHERS = NUM_PORTS - 1;
  localparam int unsigned MAX_LATENCY = NUM_PORTS + 1;

  logic [NUM_PORTS-1:0] ack;

  igp_vault_sideload u_sideload (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_zeroize    (i_zeroize),
      .i_sl_req     (i_sl_req),
      .i_sl_slot    (i_sl_slot),
      .i_next_valid (i_next_valid),
      .i_next_policy(i_next_policy),
      .i_next_key_a (i_next_key_a),
      .i_next_key_b (i_next_key_b),
      .o_sl_ack     (ack),
      .o_sl_err     (),
      .o_sl_key     (),
      .o_recov      (),
      .o_busy       ()
  );

  // Reset in the first cycle, free afterwards
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // Engines hold a request and its slot until the acknowledge and lower it in the next cycle
  logic [NUM_PORTS-1:0] req_r;
  logic [NUM_PORTS-1:0] ack_r;
  logic [NUM_PORTS-1:0][SLOT_W-1:0] slot_r;

  always_ff @(posedge i_clk) begin
    req_r  <= i_sl_req;
    ack_r  <= ack;
    slot_r <= i_sl_slot;
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    always_comb begin
      if (!init_r && i_rst_n && req_r[port] && !ack_r[port]) begin
        assume (i_sl_req[port] && (i_sl_slot[port] == slot_r[port]));
      end
      if (!init_r && ack_r[port]) begin
        assume (!i_sl_req[port]);
      end
      if (!i_rst_n) begin
        assume (!i_sl_req[port]);
      end
    end

    // Waiting time and other acknowledges of the open request
    logic [3:0] wait_r;
    logic [3:0] others_r;
    logic served_r;
    logic open;
    logic [NUM_PORTS-1:0] others;

    assign open = i_sl_req[port] && !served_r;
    assign others = ack & ~(NUM_PORTS'(1) << port);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_sl_req[port]) begin
        wait_r <= '0;
        others_r <= '0;
        served_r <= 1'b0;
      end else begin
        if (ack[port]) begin
          served_r <= 1'b1;
        end
        if (open && !ack[port]) begin
          wait_r <= wait_r + 1'b1;
          others_r <= others_r + 4'(others != '0);
        end
      end
    end

    // Served within the bound, after at most three other acknowledges
    a_latency :
    assert property (@(posedge i_clk) init_r || !i_rst_n || !open ||
        (wait_r <= 4'(MAX_LATENCY)));
    a_others :
    assert property (@(posedge i_clk) init_r || !i_rst_n || !open ||
        (others_r <= 4'(MAX_OTHERS)));

    // A lone request is acknowledged in its third cycle, the cycle after the edge that
    // follows the one that first sampled it
    logic lone_r;

    always_ff @(posedge i_clk) begin
      lone_r <= (u_sideload.pending_r == (NUM_PORTS'(1) << port));
    end

    a_lone :
    assert property (@(posedge i_clk) init_r || !i_rst_n || !(open && (wait_r == 4'd2) && lone_r) ||
        ack[port]);

    // One acknowledge per request, and only to a request
    a_ack_open :
    assert property (@(posedge i_clk) init_r || !i_rst_n || !ack[port] || open);

    always_ff @(posedge i_clk) begin
      if (!init_r && i_rst_n) begin
        c_lone : cover (ack[port] && (wait_r == 4'd2) && lone_r);
        c_worst : cover (ack[port] && (wait_r == 4'(MAX_LATENCY)) && (others_r == 4'(MAX_OTHERS)));
      end
    end
  end

  // At most one acknowledge per cycle
  a_one_ack :
  assert property (@(posedge i_clk) init_r || !i_rst_n || ($countones(ack) <= 1));

endmodule
