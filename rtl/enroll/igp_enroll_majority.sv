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
    output logic [              2:0] o_write_step,
    output logic                     o_write_pad,
    output logic                     o_compute,
    output logic [  SYM_INDEX_W-1:0] o_cw_index,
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
  localparam int unsigned BLOCKS = PUF_WORDS / 2;
  localparam int unsigned BLOCK_W = $clog2(BLOCKS + 1);
  localparam int unsigned FRONTIER_W = WRAM_ADDR_W + 1;
  localparam logic [BLOCK_W-1:0] LAST_BLOCK = BLOCK_W'(BLOCKS - 1);
  localparam logic [BLOCK_W-1:0] END_BLOCK = BLOCK_W'(BLOCKS);
  localparam logic [PLANE_INDEX_W-1:0] ALL_PLANES = PLANE_INDEX_W'(PLANES);
  localparam logic [PLANE_INDEX_W-1:0] RO_PLANES = PLANE_INDEX_W'(1);
  localparam logic [WRAM_ADDR_W-1:0] COUNT_BASE = WRAM_ADDR_W'(COUNT_ROW0);
  localparam logic [WRAM_ADDR_W-1:0] RECORD_BASE = WRAM_ADDR_W'(REC_SYM_ROW0);
  localparam logic [WRAM_ADDR_W-1:0] RECORD_STRIDE = WRAM_ADDR_W'(REC_ROWS_PER_SYM);
  localparam logic [WRAM_ADDR_W-1:0] PAD_BASE = WRAM_ADDR_W'(REC_PAD_ROW0);
  localparam logic [1:0] TIE_WORDS = 2'd2;
  localparam logic [2:0] BLOCK_WRITES = 3'(REC_ROWS_PER_SYM);
  localparam logic [2:0] RO_BLOCK_WRITES = 3'd1;
  localparam logic [2:0] PAD_WRITES = 3'(REC_PAD_ROWS);

  // The pad rows go out with the first block whose count rows all lie above them. Its
  // record stage starts once its last count row is read, so the pad rows hold no
  // unread count by then.
  localparam int unsigned PAD_AFTER = REC_ROWS - COUNT_ROW0;
  localparam int unsigned PAD_BLOCK_INDEX =
      (PAD_AFTER + COUNT_ROWS_PER_SYM - 1) / COUNT_ROWS_PER_SYM - 1;
  localparam logic [BLOCK_W-1:0] PAD_BLOCK = BLOCK_W'(PAD_BLOCK_INDEX);

  // Fetch stage
  logic [FRONTIER_W-1:0] fetch_row_r;
  logic [FRONTIER_W-1:0] fetch_row_nxt;
  logic [PLANE_INDEX_W-1:0] fetch_plane_r;
  logic [PLANE_INDEX_W-1:0] fetch_plane_nxt;
  logic [BLOCK_W-1:0] fetch_block_r;
  logic [BLOCK_W-1:0] fetch_block_nxt;
  logic [1:0] tie_count_r;
  logic [1:0] tie_count_nxt;

  // Record and lane stage
  logic res_valid_r;
  logic res_valid_nxt;
  logic [BLOCK_W-1:0] res_block_r;
  logic [BLOCK_W-1:0] res_block_nxt;
  logic [2:0] write_step_r;
  logic [2:0] write_step_nxt;
  logic lane_sent_r;
  logic lane_sent_nxt;
  logic [WRAM_ADDR_W-1:0] record_row_r;
  logic [WRAM_ADDR_W-1:0] record_row_nxt;
  logic read_locked_r;
  logic read_locked_nxt;

  logic fetching;
  logic fetch_read;
  logic [PLANE_INDEX_W-1:0] block_planes;
  logic planes_ready;
  logic ties_ready;
  logic [2:0] block_writes;
  logic [2:0] record_writes;
  logic pad_block;
  logic pad_write;
  logic [2:0] pad_step;
  logic record_write;
  logic select_read;
  logic maj_gnt;
  logic lane_move;
  logic res_complete;
  logic ent_move;
  logic compute;

  // Fetch the plane rows and tie words of the next block. RO mode has one row and no ties.
  assign block_planes = i_ro ? RO_PLANES : ALL_PLANES;
  assign fetching = i_active && (fetch_block_r != END_BLOCK);
  assign fetch_read = fetching && (fetch_plane_r != block_planes);
  assign planes_ready = (fetch_plane_r == block_planes) && !i_ret;
  assign ties_ready = i_ro || (tie_count_r == TIE_WORDS);
  assign o_ent_req = fetching && !i_ro && (tie_count_r != TIE_WORDS);
  assign ent_move = o_ent_req && i_ent_ack;
  assign compute = fetching && planes_ready && ties_ready && !res_valid_r;

  // Write the record rows, the pad rows with one block, and send the lane
  assign block_writes = i_ro ? RO_BLOCK_WRITES : BLOCK_WRITES;
  assign pad_block = (res_block_r == PAD_BLOCK);
  assign record_writes = block_writes + (pad_block ? PAD_WRITES : '0);
  assign record_write = res_valid_r && (write_step_r != record_writes);
  assign pad_write = record_write && (write_step_r >= block_writes);
  assign pad_step = write_step_r - block_writes;
  assign select_read = fetch_read && (!record_write || read_locked_r);
  assign maj_gnt = i_active && (select_read || record_write) && i_ram_gnt;
  assign lane_move = o_lane_valid && i_lane_ready;
  assign res_complete = res_valid_r && (write_step_r == record_writes) && lane_sent_r;

  // Offset row first, then the class rows of the block's two words, then the pad rows
  always_comb begin
    if (pad_write) begin
      o_write_addr = PAD_BASE + WRAM_ADDR_W'(pad_step);
    end else begin
      o_write_addr = record_row_r + WRAM_ADDR_W'(write_step_r);
    end
  end

  // Advance the fetch and record stages
  always_comb begin
    fetch_row_nxt   = fetch_row_r;
    fetch_plane_nxt = fetch_plane_r;
    fetch_block_nxt = fetch_block_r;
    tie_count_nxt   = tie_count_r;
    res_valid_nxt   = res_valid_r;
    res_block_nxt   = res_block_r;
    write_step_nxt  = write_step_r;
    lane_sent_nxt   = lane_sent_r;
    record_row_nxt  = record_row_r;
    read_locked_nxt = 1'b0;
    if (i_wipe) begin
      fetch_row_nxt   = FRONTIER_W'(i_start_ro ? RECORD_BASE : COUNT_BASE);
      fetch_plane_nxt = '0;
      fetch_block_nxt = '0;
      tie_count_nxt   = '0;
      res_valid_nxt   = 1'b0;
      res_block_nxt   = '0;
      write_step_nxt  = '0;
      lane_sent_nxt   = 1'b0;
      record_row_nxt  = RECORD_BASE;
    end else if (i_active) begin
      // Plane reads. RO mode reads each block's offset row and skips its class rows.
      read_locked_nxt = select_read && !i_ram_gnt;
      if (maj_gnt && select_read) begin
        fetch_row_nxt   = fetch_row_r + (i_ro ? FRONTIER_W'(RECORD_STRIDE) : FRONTIER_W'(1));
        fetch_plane_nxt = fetch_plane_r + 1'b1;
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
        record_row_nxt = record_row_r + RECORD_STRIDE;
      end

      // Move a fetched block into the record stage
      if (compute) begin
        res_valid_nxt   = 1'b1;
        res_block_nxt   = fetch_block_r;
        fetch_plane_nxt = '0;
        fetch_block_nxt = fetch_block_r + 1'b1;
        tie_count_nxt   = '0;
      end
    end
  end

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_row_r   <= FRONTIER_W'(COUNT_BASE);
      fetch_plane_r <= '0;
      fetch_block_r <= '0;
      tie_count_r   <= '0;
      res_valid_r   <= 1'b0;
      res_block_r   <= '0;
      write_step_r  <= '0;
      lane_sent_r   <= 1'b0;
      record_row_r  <= RECORD_BASE;
      read_locked_r <= 1'b0;
    end else begin
      fetch_row_r   <= fetch_row_nxt;
      fetch_plane_r <= fetch_plane_nxt;
      fetch_block_r <= fetch_block_nxt;
      tie_count_r   <= tie_count_nxt;
      res_valid_r   <= res_valid_nxt;
      res_block_r   <= res_block_nxt;
      write_step_r  <= write_step_nxt;
      lane_sent_r   <= lane_sent_nxt;
      record_row_r  <= record_row_nxt;
      read_locked_r <= read_locked_nxt;
    end
  end

  // Outputs
  assign o_read = select_read;
  assign o_read_addr = fetch_row_r[WRAM_ADDR_W-1:0];
  assign o_read_plane = fetch_plane_r;
  assign o_write = record_write;
  assign o_write_step = write_step_r;
  assign o_write_pad = pad_write;
  assign o_compute = compute;
  assign o_cw_index = fetch_block_r;
  assign o_tie_high = tie_count_r[0];
  assign o_release = res_complete;
  assign o_lane_valid = res_valid_r && !lane_sent_r;
  assign o_lane_last = o_lane_valid && (res_block_r == LAST_BLOCK);
  assign o_finish = res_complete && (res_block_r == LAST_BLOCK);

`ifndef SYNTHESIS
  // The pad rows lie between the last block's record rows and the first row above
  // the record, and their block comes after the block whose count rows reach them
  initial begin
    a_layout :
    assert ((REC_PAD_ROW0 + REC_PAD_ROWS == REC_ROWS) && (PAD_BLOCK_INDEX < BLOCKS) &&
            (COUNT_ROW0 + COUNT_ROWS_PER_SYM * (PAD_BLOCK_INDEX + 1) >= REC_ROWS));
  end

  // A record write never reaches a row that is still unread. RO mode keeps no counts,
  // so its pad rows, which lie above its last offset row, are exempt.
  a_record_below_frontier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_active && o_write && !o_read && !(i_ro && pad_write)) |->
      (FRONTIER_W'(o_write_addr) < fetch_row_r));

  // Record writes stay inside the record, below its header and tag
  a_record_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_active && o_write && !o_read) |->
      (o_write_addr >= RECORD_BASE) && (o_write_addr < WRAM_ADDR_W'(REC_ROWS)));

  // Every pad row is written once before the pass ends
  logic [2:0] pads_written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_wipe) begin
      pads_written_r <= '0;
    end else if (maj_gnt && pad_write && !select_read) begin
      pads_written_r <= pads_written_r + 1'b1;
    end
  end

  a_pads_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_finish |-> (pads_written_r == PAD_WRITES));

  // The entropy request holds until acknowledged
  a_ent_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_wipe)
      i_rst_n && !i_wipe && (o_ent_req && !i_ent_ack) |=> o_ent_req);

  // RO mode draws no tie word and writes only the offset row and the pad rows
  a_ro_no_ties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ro |-> !o_ent_req);
  a_ro_offset_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_ro && o_write) |->
      ((write_step_r == 3'd0) || pad_write));

`endif

endmodule
