// Work RAM with client mux and wipe

module igp_wram
  import igp_pkg::*;
(
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_wipe,
    output logic                                         o_wipe_busy,
    input  logic                                         i_range_wipe,
    input  logic [     WRAM_ADDR_W-1:0]                  i_range_first,
    input  logic [     WRAM_ADDR_W-1:0]                  i_range_last,
    output logic                                         o_range_busy,
    output logic                                         o_range_done,
    input  logic [NUM_WRAM_CLIENTS-1:0]                  i_req,
    input  logic [NUM_WRAM_CLIENTS-1:0]                  i_we,
    input  logic [NUM_WRAM_CLIENTS-1:0][WRAM_ADDR_W-1:0] i_addr,
    input  logic [NUM_WRAM_CLIENTS-1:0][WRAM_DATA_W-1:0] i_wdata,
    input  logic [NUM_WRAM_CLIENTS-1:0][WRAM_DATA_W-1:0] i_wmask,
    output logic [NUM_WRAM_CLIENTS-1:0]                  o_gnt,
    output logic [     WRAM_DATA_W-1:0]                  o_rdata,
    output logic                                         o_busy,
    output logic                                         o_fsm_err
);

  typedef enum int unsigned {
    W_IDLE  = 0,
    W_WIPE  = 1,
    W_RANGE = 2,
    W_FLUSH = 3
  } wipe_state_e;
  localparam int unsigned NUM_W = 4;
  localparam logic [NUM_W-1:0] FSM_IDLE = NUM_W'(1) << W_IDLE;
  localparam logic [NUM_W-1:0] FSM_WIPE = NUM_W'(1) << W_WIPE;
  localparam logic [NUM_W-1:0] FSM_RANGE = NUM_W'(1) << W_RANGE;
  localparam logic [NUM_W-1:0] FSM_FLUSH = NUM_W'(1) << W_FLUSH;
  localparam logic [WRAM_ADDR_W-1:0] LAST_ROW = WRAM_ADDR_W'(WRAM_ROWS - 1);

  logic [NUM_W-1:0] fsm_r;
  logic [NUM_W-1:0] fsm_nxt;
  logic [WRAM_ADDR_W-1:0] wipe_row_r;
  logic [WRAM_ADDR_W-1:0] wipe_row_nxt;
  logic [WRAM_ADDR_W-1:0] range_last_r;
  logic [WRAM_ADDR_W-1:0] range_last_nxt;
  logic wiping;
  logic ranging;
  logic flushing;

  logic [NUM_WRAM_CLIENTS-1:0] gnt;
  logic ram_req;
  logic ram_we;
  logic [WRAM_ADDR_W-1:0] ram_addr;
  logic [WRAM_DATA_W-1:0] ram_wdata;
  logic [WRAM_DATA_W-1:0] ram_wmask;

  // Reset enters the wipe, so the RAM is cleared after every reset
  igp_flop #(
      .WIDTH      (NUM_W),
      .RESET_VALUE(FSM_WIPE)
  ) u_fsm (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (fsm_nxt),
      .o_q    (fsm_r)
  );

  assign wiping   = fsm_r[W_WIPE];
  assign ranging  = fsm_r[W_RANGE];
  assign flushing = fsm_r[W_FLUSH];

  // Restart from row 0 on every request, so each row is cleared after it. A ranged
  // wipe gives way to a full one, and ends by reading its last row back so that the
  // read data register no longer holds a row from before the wipe.
  always_comb begin
    fsm_nxt = fsm_r;
    wipe_row_nxt = wipe_row_r;
    range_last_nxt = range_last_r;
    if (i_wipe) begin
      fsm_nxt = FSM_WIPE;
      wipe_row_nxt = '0;
    end else if (i_range_wipe && !wiping) begin
      fsm_nxt = FSM_RANGE;
      wipe_row_nxt = i_range_first;
      range_last_nxt = i_range_last;
    end else if (wiping) begin
      wipe_row_nxt = wipe_row_r + 1'b1;
      if (wipe_row_r == LAST_ROW) begin
        fsm_nxt = FSM_IDLE;
      end
    end else if (ranging) begin
      if (wipe_row_r == range_last_r) begin
        fsm_nxt = FSM_FLUSH;
      end else begin
        wipe_row_nxt = wipe_row_r + 1'b1;
      end
    end else if (flushing) begin
      fsm_nxt = FSM_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wipe_row_r   <= '0;
      range_last_r <= '0;
    end else begin
      wipe_row_r   <= wipe_row_nxt;
      range_last_r <= range_last_nxt;
    end
  end

  // Grant the lowest requesting client
  always_comb begin
    gnt = '0;
    if (fsm_r[W_IDLE]) begin
      for (int client = NUM_WRAM_CLIENTS - 1; client >= 0; client--) begin
        if (i_req[client]) begin
          gnt = '0;
          gnt[client] = 1'b1;
        end
      end
    end
  end

  // Select the RAM access
  always_comb begin
    ram_req = !fsm_r[W_IDLE];
    ram_we = !flushing;
    ram_addr = wipe_row_r;
    ram_wdata = '0;
    ram_wmask = '1;
    for (int unsigned client = 0; client < NUM_WRAM_CLIENTS; client++) begin
      if (gnt[client]) begin
        ram_req = 1'b1;
        ram_we = i_we[client];
        ram_addr = i_addr[client];
        ram_wdata = i_wdata[client];
        ram_wmask = i_wmask[client];
      end
    end
  end

  igp_ram_sp u_ram (
      .i_clk  (i_clk),
      .i_req  (ram_req),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .i_wmask(ram_wmask),
      .o_rdata(o_rdata)
  );

  // Outputs
  assign o_gnt = gnt;
  assign o_wipe_busy = wiping;
  assign o_range_busy = ranging || flushing;
  assign o_range_done = flushing;
  assign o_busy = !fsm_r[W_IDLE] || (|i_req);
  assign o_fsm_err = !$onehot(fsm_r);

`ifndef SYNTHESIS
  // Antecedents that span an edge also check the reset, because a reset held low for one
  // edge only has risen again before the assertions run at that edge

  // At most one grant, and only to a requester
  a_gnt_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_gnt));

  a_gnt_to_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_gnt & ~i_req) == '0);

  // Nothing is granted during a wipe
  a_no_gnt_wipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wiping |-> (o_gnt == '0));
  a_no_gnt_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_range_busy |-> (o_gnt == '0));

  // A ranged wipe starts at its first row, writes zero to every row up to its last,
  // one per cycle, and then reads its last row back as zero
  a_range_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_range_wipe && !i_wipe && !wiping |=> ranging && (wipe_row_r == $past(
      i_range_first
  )));
  a_range_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ranging |-> ram_req && ram_we && (ram_addr == wipe_row_r) && (ram_wdata == '0) &&
      (ram_wmask == '1));
  a_range_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && ranging && !i_wipe && !i_range_wipe && (wipe_row_r != range_last_r) |=>
      ranging && (wipe_row_r == $past(
      wipe_row_r
  ) + 1'b1));
  a_range_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && ranging && !i_wipe && !i_range_wipe && (wipe_row_r == range_last_r) |=>
      flushing && (wipe_row_r == $past(
      range_last_r
  )));
  a_range_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flushing |-> ram_req && !ram_we && (ram_addr == range_last_r));
  a_range_read_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && flushing |=> (o_rdata == '0));

  // A wipe covers every row once, in order. The sampled reset is part of the
  // trigger, so a reset released on the clock edge does not start a false attempt.
  a_wipe_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rst_n && wiping && !i_wipe &&
      (wipe_row_r != LAST_ROW))
      |=> wiping && (wipe_row_r == $past(
      wipe_row_r
  ) + 1'b1));

  // Clients hold a request and its fields until the grant. A zeroize clears the
  // clients while the wipe runs, so only requests outside a wipe are checked.
  for (genvar client = 0; client < NUM_WRAM_CLIENTS; client++) begin : g_client_check
    a_req_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_wipe)
        i_rst_n && (i_req[client] && !o_gnt[client] && !wiping) |=> i_req[client] && $stable(
        i_we[client]
    ) && $stable(
        i_addr[client]
    ) && (!i_we[client] || ($stable(
        i_wdata[client]
    ) && $stable(
        i_wmask[client]
    ))));
  end

  // Fixed priority, and a grant whenever a client asks outside a full or ranged wipe
  a_gnt_priority :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_gnt != '0) |-> ((i_req & (o_gnt - 1'b1)) == '0));
  a_gnt_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !wiping && !o_range_busy && (i_req != '0) |-> (o_gnt != '0));

  // The engine runs alone during an attest command, so it never meets another client
  // and is granted in the cycle of its request
  a_engine_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req[WC_PKA] |-> ((i_req & ~(NUM_WRAM_CLIENTS'(1) << WC_PKA)) == '0));
  a_engine_at_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req[WC_PKA] && fsm_r[W_IDLE] |-> o_gnt[WC_PKA]);

  // A wipe writes zeros to its row, and it starts in the cycle after a request
  a_wipe_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wiping |-> ram_req && ram_we && (ram_addr == wipe_row_r) && (ram_wdata == '0) &&
      (ram_wmask == '1));
  a_wipe_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_wipe |=> wiping);
`endif

endmodule
