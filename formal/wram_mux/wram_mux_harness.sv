// Work RAM mux proof

module wram_mux_harness
  import igp_pkg::*;
(
    input logic                                         i_clk,
    input logic                                         i_rst_n,
    input logic                                         i_wipe,
    input logic                                         i_range_wipe,
    input logic [     WRAM_ADDR_W-1:0]                  i_range_first,
    input logic [     WRAM_ADDR_W-1:0]                  i_range_last,
    input logic [NUM_WRAM_CLIENTS-1:0]                  i_req,
    input logic [NUM_WRAM_CLIENTS-1:0]                  i_we,
    input logic [NUM_WRAM_CLIENTS-1:0][WRAM_ADDR_W-1:0] i_addr,
    input logic [NUM_WRAM_CLIENTS-1:0][WRAM_DATA_W-1:0] i_wdata,
    input logic [NUM_WRAM_CLIENTS-1:0][WRAM_DATA_W-1:0] i_wmask
);

  logic wipe_busy;
  logic range_busy;
  logic range_done;
  logic [NUM_WRAM_CLIENTS-1:0] gnt;

  igp_wram u_wram (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wipe       (i_wipe),
      .o_wipe_busy  (wipe_busy),
      .i_range_wipe (i_range_wipe),
      .i_range_first(i_range_first),
      .i_range_last (i_range_last),
      .o_range_busy (range_busy),
      .o_range_done (range_done),
      .i_req        (i_req),
      .i_we         (i_we),
      .i_addr       (i_addr),
      .i_wdata      (i_wdata),
      .i_wmask      (i_wmask),
      .o_gnt        (gnt),
      .o_rdata      (),
      .o_busy       (),
      .o_fsm_err    ()
  );

  // Reset in the first cycle, free afterwards
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // RAM port as the array sees it
  logic ram_req;
  logic ram_we;
  logic [WRAM_ADDR_W-1:0] ram_addr;
  logic [WRAM_DATA_W-1:0] ram_wdata;
  logic [WRAM_DATA_W-1:0] ram_wmask;

  assign ram_req = u_wram.u_ram.i_req;
  assign ram_we = u_wram.u_ram.i_we;
  assign ram_addr = u_wram.u_ram.i_addr;
  assign ram_wdata = u_wram.u_ram.i_wdata;
  assign ram_wmask = u_wram.u_ram.i_wmask;

  // Expected wipe row, restarted by a request and by reset
  logic wipe_prev_r;
  logic [WRAM_ADDR_W:0] wipe_row_r;
  logic wiping_r;

  always_ff @(posedge i_clk) begin
    wipe_prev_r <= i_wipe;
    if (!i_rst_n || i_wipe) begin
      wipe_row_r <= '0;
      wiping_r   <= 1'b1;
    end else if (wiping_r) begin
      wipe_row_r <= wipe_row_r + 1'b1;
      if (wipe_row_r == (WRAM_ADDR_W + 1)'(WRAM_ROWS - 1)) begin
        wiping_r <= 1'b0;
      end
    end
  end

  // Expected ranged wipe: rows from the first to the last, then one read of the last row.
  // A full wipe request takes over.
  logic ranging_r;
  logic flushing_r;
  logic [WRAM_ADDR_W-1:0] range_row_r;
  logic [WRAM_ADDR_W-1:0] range_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_wipe) begin
      ranging_r  <= 1'b0;
      flushing_r <= 1'b0;
    end else if (i_range_wipe && !wiping_r) begin
      ranging_r    <= 1'b1;
      flushing_r   <= 1'b0;
      range_row_r  <= i_range_first;
      range_last_r <= i_range_last;
    end else if (ranging_r) begin
      if (range_row_r == range_last_r) begin
        ranging_r  <= 1'b0;
        flushing_r <= 1'b1;
      end else begin
        range_row_r <= range_row_r + 1'b1;
      end
    end else begin
      flushing_r <= 1'b0;
    end
  end

  a_range_flag :
  assert property (@(posedge i_clk) init_r || !i_rst_n ||
      (range_busy == (ranging_r || flushing_r)));
  a_range_write :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !ranging_r || (ram_req && ram_we &&
      (ram_addr == range_row_r) && (ram_wdata == '0) && (ram_wmask == '1)));
  a_range_done :
  assert property (@(posedge i_clk) init_r || !i_rst_n || (range_done == flushing_r));
  a_range_flush :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !flushing_r || (ram_req && !ram_we &&
      (ram_addr == range_last_r)));

  // One grant per cycle, to a requester, by fixed priority
  a_one_grant :
  assert property (@(posedge i_clk) init_r || !i_rst_n || ($countones(gnt) <= 1));
  a_grant_to_req :
  assert property (@(posedge i_clk) init_r || !i_rst_n || ((gnt & ~i_req) == '0));
  a_priority :
  assert property (@(posedge i_clk) init_r || !i_rst_n || (gnt == '0) ||
      ((i_req & (gnt - 1'b1)) == '0));

  // No grant during a full or ranged wipe, and a grant whenever a client asks outside one
  a_no_grant_in_wipe :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !(wipe_busy || range_busy) ||
      (gnt == '0));
  a_progress :
  assert property (@(posedge i_clk) init_r || !i_rst_n || wipe_busy || range_busy ||
      (i_req == '0) || (gnt != '0));

  // The wipe writes zeros to every row once, in order, and then ends
  a_wipe_flag :
  assert property (@(posedge i_clk) init_r || !i_rst_n || (wipe_busy == wiping_r));
  a_wipe_write :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !wiping_r || (ram_req && ram_we &&
      (ram_addr == wipe_row_r[WRAM_ADDR_W-1:0]) && (ram_wdata == '0) && (ram_wmask == '1)));

  // The wipe flag rises in the cycle after a request
  a_wipe_start :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !wipe_prev_r || wipe_busy);

  // The granted client alone reaches the RAM
  for (genvar client = 0; client < NUM_WRAM_CLIENTS; client++) begin : g_client
    a_port :
    assert property (@(posedge i_clk) init_r || !i_rst_n || !gnt[client] || (ram_req &&
        (ram_we == i_we[client]) && (ram_addr == i_addr[client]) &&
        (ram_wdata == i_wdata[client]) && (ram_wmask == i_wmask[client])));
  end

  // No RAM access without a grant or a wipe
  a_quiet :
  assert property (@(posedge i_clk) init_r || !i_rst_n || wipe_busy || range_busy || (gnt != '0) ||
      !ram_req);

endmodule
