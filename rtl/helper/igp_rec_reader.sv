// Record row prefetch buffer

module igp_rec_reader
  import igp_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_clear,
    input  logic                   i_start,
    input  logic [WRAM_ADDR_W-1:0] i_last_row,
    input  logic                   i_rewind,
    input  logic [WRAM_ADDR_W-1:0] i_rewind_row,
    input  logic                   i_pop,
    output logic                   o_valid,
    output logic                   o_full,
    output logic [WRAM_DATA_W-1:0] o_head,
    output logic [WRAM_ADDR_W-1:0] o_head_row,
    output logic                   o_busy,
    output logic                   o_ram_req,
    output logic [WRAM_ADDR_W-1:0] o_ram_addr,
    input  logic                   i_ram_gnt,
    input  logic [WRAM_DATA_W-1:0] i_ram_rdata
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);

  logic [DEPTH-1:0][WRAM_DATA_W-1:0] mem_r;
  logic [DEPTH-1:0][WRAM_DATA_W-1:0] mem_nxt;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [FILL_W-1:0] count_r;
  logic [FILL_W-1:0] count_nxt;
  logic active_r;
  logic active_nxt;
  logic [WRAM_ADDR_W-1:0] next_row_r;
  logic [WRAM_ADDR_W-1:0] next_row_nxt;
  logic [WRAM_ADDR_W-1:0] last_row_r;
  logic [WRAM_ADDR_W-1:0] last_row_nxt;
  logic [WRAM_ADDR_W-1:0] head_row_r;
  logic [WRAM_ADDR_W-1:0] head_row_nxt;
  logic inflight_r;
  logic inflight_nxt;
  logic hold_r;
  logic hold_nxt;
  logic rewind_r;
  logic rewind_nxt;
  logic [WRAM_ADDR_W-1:0] rewind_row_r;
  logic [WRAM_ADDR_W-1:0] rewind_row_nxt;

  logic more_rows;
  logic space;
  logic push;
  logic pop;

  // Read ahead while a row is left and the buffer has room for it
  assign more_rows = active_r && (next_row_r <= last_row_r);
  assign space = (count_r + FILL_W'(inflight_r)) < FILL_W'(DEPTH);
  assign o_ram_req = hold_r || (more_rows && space && !rewind_r);
  assign o_ram_addr = next_row_r;

  assign push = inflight_r;
  assign pop = i_pop && (count_r != '0);

  always_comb begin
    mem_nxt = mem_r;
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    count_nxt = count_r;
    active_nxt = active_r;
    next_row_nxt = next_row_r;
    last_row_nxt = last_row_r;
    head_row_nxt = head_row_r;
    inflight_nxt = o_ram_req && i_ram_gnt;
    hold_nxt = o_ram_req && !i_ram_gnt;
    rewind_nxt = rewind_r;
    rewind_row_nxt = rewind_row_r;

    if (o_ram_req && i_ram_gnt) begin
      next_row_nxt = next_row_r + 1'b1;
    end

    if (push) begin
      mem_nxt[wr_ptr_r] = i_ram_rdata;
      wr_ptr_nxt = (wr_ptr_r == LAST_PTR) ? '0 : wr_ptr_r + 1'b1;
    end

    if (pop) begin
      rd_ptr_nxt   = (rd_ptr_r == LAST_PTR) ? '0 : rd_ptr_r + 1'b1;
      head_row_nxt = head_row_r + 1'b1;
    end

    count_nxt = count_r + FILL_W'(push) - FILL_W'(pop);

    if (i_rewind) begin
      rewind_nxt = 1'b1;
      rewind_row_nxt = i_rewind_row;
    end

    // Flush once no read is pending or returning, then read from the rewind row
    if (rewind_r && !hold_r && !inflight_r) begin
      rewind_nxt = 1'b0;
      wr_ptr_nxt = '0;
      rd_ptr_nxt = '0;
      count_nxt = '0;
      next_row_nxt = rewind_row_r;
      head_row_nxt = rewind_row_r;
    end

    if (i_start) begin
      active_nxt = 1'b1;
      last_row_nxt = i_last_row;
      next_row_nxt = '0;
      head_row_nxt = '0;
      wr_ptr_nxt = '0;
      rd_ptr_nxt = '0;
      count_nxt = '0;
      rewind_nxt = 1'b0;
    end

    if (i_clear) begin
      mem_nxt = '0;
      wr_ptr_nxt = '0;
      rd_ptr_nxt = '0;
      count_nxt = '0;
      active_nxt = 1'b0;
      next_row_nxt = '0;
      last_row_nxt = '0;
      head_row_nxt = '0;
      inflight_nxt = 1'b0;
      hold_nxt = 1'b0;
      rewind_nxt = 1'b0;
      rewind_row_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_r <= '0;
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r <= '0;
      active_r <= 1'b0;
      next_row_r <= '0;
      last_row_r <= '0;
      head_row_r <= '0;
      inflight_r <= 1'b0;
      hold_r <= 1'b0;
      rewind_r <= 1'b0;
      rewind_row_r <= '0;
    end else begin
      mem_r <= mem_nxt;
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r <= count_nxt;
      active_r <= active_nxt;
      next_row_r <= next_row_nxt;
      last_row_r <= last_row_nxt;
      head_row_r <= head_row_nxt;
      inflight_r <= inflight_nxt;
      hold_r <= hold_nxt;
      rewind_r <= rewind_nxt;
      rewind_row_r <= rewind_row_nxt;
    end
  end

  assign o_valid = (count_r != '0) && !rewind_r;
  assign o_full = (count_r == FILL_W'(DEPTH)) && !rewind_r;
  assign o_head = mem_r[rd_ptr_r];
  assign o_head_row = head_row_r;
  assign o_busy = hold_r || inflight_r || rewind_r;

`ifndef SYNTHESIS
  // Antecedents that span an edge also check the reset, because a reset held low for one
  // edge only has risen again before the assertions run at that edge

  // Requests hold until granted, the buffer never overflows or underflows. A clear
  // drops the request in the next cycle, so a clear cycle starts no hold check.
  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_rst_n && o_ram_req && !i_ram_gnt && !i_clear |=> o_ram_req && $stable(
      o_ram_addr
  ));
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      push && !pop |-> (count_r < FILL_W'(DEPTH)));
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_pop |-> (count_r != '0));
  a_start_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !hold_r && !inflight_r);
`endif

endmodule
