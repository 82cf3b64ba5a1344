// Enrollment majority pass sequencing

module igp_enroll_majority
  import igp_pkg::*;
#(
    parameter int unsigned PLANE_INDEX_W = 3
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_wipe,
    input  logic                     i_start_ro,
    input  logic                     i_active,
    input  logic                     i_ro,
    input  logic                     i_ram_gnt,
    input  logic                     i_ret,
    output logic                     o_read,
    output logic [  WRAM_ADDR_W-1:0] o_read_addr,
    output logic [PLANE_INDEX_W-1:0] o_read_plane,
    output logic                     o_write,
    output logic [  WRAM_ADDR_W-1:0] o_write_addr,
    output logic [              1:0] o_write_step,
    output logic                     o_compute,
    output logic [  SYM_INDEX_W-1:0] o_cw_index,
    output logic                     o_high_half,
    output logic                     o_ent_req,
    input  logic                     i_ent_ack,
    output logic                     o_tie_high,
    output logic                     o_release,
    output logic                     o_lane_valid,
    output logic                     o_lane_last,
    input  logic                     i_lane_ready,
    output logic                     o_finish
);

  localparam int unsigned PLANES = COUNT_W;
  localparam int unsigned HALVES = PUF_WORDS / 2;
  localparam int unsigned HALF_W = 7;
  localparam int unsigned FRONTIER_W = WRAM_ADDR_W + 1;
  localparam logic [HALF_W-1:0] LAST_HALF = HALF_W'(HALVES - 1);
  localparam logic [HALF_W-1:0] END_HALF = HALF_W'(HALVES);
  localparam logic [PLANE_INDEX_W-1:0] ALL_PLANES = PLANE_INDEX_W'(PLANES);
  localparam logic [PLANE_INDEX_W-1:0] RO_PLANES = PLANE_INDEX_W'(1);
  localparam logic [WRAM_ADDR_W-1:0] COUNT_BASE = WRAM_ADDR_W'(COUNT_ROW0);
  localparam logic [WRAM_ADDR_W-1:0] RECORD_BASE = WRAM_ADDR_W'(REC_SYM_ROW0);
  localparam logic [WRAM_ADDR_W-1:0] RECORD_STRIDE = WRAM_ADDR_W'(REC_ROWS_PER_SYM);
  localparam logic [FRONTIER_W-1:0] RO_SYMBOL_GAP = FRONTIER_W'(REC_ROWS_PER_SYM - 1);
  localparam logic [WRAM_ADDR_W-1:0] CLASS_ROW = WRAM_ADDR_W'(2);
  localparam logic [1:0] TIE_WORDS = 2'd2;
  localparam logic [1:0] RECORD_WRITES = 2'd3;
  localparam logic [1:0] RO_RECORD_WRITES = 2'd1;

  // Fetch stage
  logic [FRONTIER_W-1:0] fetch_row_r;
  logic [FRONTIER_W-1:0] fetch_row_nxt;
  logic [PLANE_INDEX_W-1:0] fetch_plane_r;
  logic [PLANE_INDEX_W-1:0] fetch_plane_nxt;
  logic [HALF_W-1:0] fetch_half_r;
  logic [HALF_W-1:0] fetch_half_nxt;
  logic [1:0] tie_count_r;
  logic [1:0] tie_count_nxt;

  // Record and lane stage
  logic res_valid_r;
  logic res_valid_nxt;
  logic [HALF_W-1:0] res_half_r;
  logic [HALF_W-1:0] res_half_nxt;
  logic [1:0] write_step_r;
  logic [1:0] write_step_nxt;
  logic lane_sent_r;
  logic lane_sent_nxt;
  logic [WRAM_ADDR_W-1:0] record_row_r;
  logic [WRAM_ADDR_W-1:0] record_row_nxt;
  logic read_locked_r;
  logic read_locked_nxt;

  logic fetching;
  logic fetch_read;
  logic [PLANE_INDEX_W-1:0] half_planes;
  logic planes_ready;
  logic ties_ready;
  logic [1:0] record_writes;
  logic record_write;
  logic select_read;
  logic maj_gnt;
  logic lane_move;
  logic res_complete;
  logic ent_move;
  logic compute;

  // Fetch the plane rows and tie words of the next half. RO mode has one row and no ties.
  assign half_planes = i_ro ? RO_PLANES : ALL_PLANES;
  assign fetching = i_active && (fetch_half_r != END_HALF);
  assign fetch_read = fetching && (fetch_plane_r != half_planes);
  assign planes_ready = (fetch_plane_r == half_planes) && !i_ret;
  assign ties_ready = i_ro || (tie_count_r == TIE_WORDS);
  assign o_ent_req = fetching && !i_ro && (tie_count_r != TIE_WORDS);
  assign ent_move = o_ent_req && i_ent_ack;
  assign compute = fetching && planes_ready && ties_ready && !res_valid_r;

  // Write the record rows and send the lane
  assign record_writes = i_ro ? RO_RECORD_WRITES : RECORD_WRITES;
  assign record_write = res_valid_r && (write_step_r != record_writes);
  assign select_read = fetch_read && (!record_write || read_locked_r);
  assign maj_gnt = i_active && (select_read || record_write) && i_ram_gnt;
  assign lane_move = o_lane_valid && i_lane_ready;
  assign res_complete = res_valid_r && (write_step_r == record_writes) && lane_sent_r;

  // Address of each record write: offset row, then two class rows
  always_comb begin
    case (write_step_r)
      2'd0: o_write_addr = record_row_r + WRAM_ADDR_W'(res_half_r[0]);
      2'd1: o_write_addr = record_row_r + CLASS_ROW + WRAM_ADDR_W'({res_half_r[0], 1'b0});
      default: o_write_addr = record_row_r + CLASS_ROW + WRAM_ADDR_W'({res_half_r[0], 1'b1});
    endcase
  end

  // Advance the fetch and record stages
  always_comb begin
    fetch_row_nxt = fetch_row_r;
    fetch_plane_nxt = fetch_plane_r;
    fetch_half_nxt = fetch_half_r;
    tie_count_nxt = tie_count_r;
    res_valid_nxt = res_valid_r;
    res_half_nxt = res_half_r;
    write_step_nxt = write_step_r;
    lane_sent_nxt = lane_sent_r;
    record_row_nxt = record_row_r;
    read_locked_nxt = 1'b0;
    if (i_wipe) begin
      fetch_row_nxt = FRONTIER_W'(i_start_ro ? RECORD_BASE : COUNT_BASE);
      fetch_plane_nxt = '0;
      fetch_half_nxt = '0;
      tie_count_nxt = '0;
      res_valid_nxt = 1'b0;
      res_half_nxt = '0;
      write_step_nxt = '0;
      lane_sent_nxt = 1'b0;
      record_row_nxt = RECORD_BASE;
    end else if (i_active) begin
      // Plane reads. RO mode reads a symbol's two offset rows, then skips its class rows.
      read_locked_nxt = select_read && !i_ram_gnt;
      if (maj_gnt && select_read) begin
        fetch_row_nxt   = fetch_row_r + 1'b1;
        fetch_plane_nxt = fetch_plane_r + 1'b1;
        if (i_ro && fetch_half_r[0]) begin
          fetch_row_nxt = fetch_row_r + RO_SYMBOL_GAP;
        end
      end

      // Tie words
      if (ent_move) begin
        tie_count_nxt = tie_count_r + 1'b1;
      end

      // Record writes and lane
      if (maj_gnt && !select_read) begin
        write_step_nxt = write_step_r + 1'b1;
      end
      if (lane_move) begin
        lane_sent_nxt = 1'b1;
      end
      if (res_complete) begin
        res_valid_nxt  = 1'b0;
        write_step_nxt = '0;
        lane_sent_nxt  = 1'b0;
        if (res_half_r[0]) begin
          record_row_nxt = record_row_r + RECORD_STRIDE;
        end
      end

      // Move a fetched half into the record stage
      if (compute) begin
        res_valid_nxt = 1'b1;
        res_half_nxt = fetch_half_r;
        fetch_plane_nxt = '0;
        fetch_half_nxt = fetch_half_r + 1'b1;
        tie_count_nxt = '0;
      end
    end
  end

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_row_r <= FRONTIER_W'(COUNT_BASE);
      fetch_plane_r <= '0;
      fetch_half_r <= '0;
      tie_count_r <= '0;
      res_valid_r <= 1'b0;
      res_half_r <= '0;
      write_step_r <= '0;
      lane_sent_r <= 1'b0;
      record_row_r <= RECORD_BASE;
      read_locked_r <= 1'b0;
    end else begin
      fetch_row_r <= fetch_row_nxt;
      fetch_plane_r <= fetch_plane_nxt;
      fetch_half_r <= fetch_half_nxt;
      tie_count_r <= tie_count_nxt;
      res_valid_r <= res_valid_nxt;
      res_half_r <= res_half_nxt;
      write_step_r <= write_step_nxt;
      lane_sent_r <= lane_sent_nxt;
      record_row_r <= record_row_nxt;
      read_locked_r <= read_locked_nxt;
    end
  end

  // Outputs
  assign o_read = select_read;
  assign o_read_addr = fetch_row_r[WRAM_ADDR_W-1:0];
  assign o_read_plane = fetch_plane_r;
  assign o_write = record_write;
  assign o_write_step = write_step_r;
  assign o_compute = compute;
  assign o_cw_index = SYM_INDEX_W'(fetch_half_r[HALF_W-1:1]);
  assign o_high_half = fetch_half_r[0];
  assign o_tie_high = tie_count_r[0];
  assign o_release = res_complete;
  assign o_lane_valid = res_valid_r && !lane_sent_r;
  assign o_lane_last = o_lane_valid && (res_half_r == LAST_HALF);
  assign o_finish = res_complete && (res_half_r == LAST_HALF);

`ifndef SYNTHESIS
  // A record write never reaches a row that is still unread
  a_record_below_frontier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_active && o_write && !o_read) |->
      (FRONTIER_W'(o_write_addr) < fetch_row_r));

  // The entropy request holds until acknowledged
  a_ent_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_wipe)
      i_rst_n && !i_wipe && (o_ent_req && !i_ent_ack) |=> o_ent_req);

  // RO mode draws no tie word and writes only the offset row
  a_ro_no_ties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ro |-> !o_ent_req);
  a_ro_offset_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_ro && o_write) |->
      (write_step_r == 2'd0));

`endif

endmodule
