// Helper write data proof

module helper_hwdata_harness
  import igp_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input config_t                       i_cfg,
    input logic                          i_clear,
    input logic                          i_start,
    input helper_op_e                    i_op,
    input logic        [     TAG_W-1:0]  i_tag,
    input logic                          i_ram_gnt,
    input logic        [WRAM_DATA_W-1:0] i_ram_rdata_a,
    input logic        [WRAM_DATA_W-1:0] i_ram_rdata_b,
    input logic                          i_lane_ready,
    input logic        [           31:0] i_hrdata,
    input logic                          i_hready,
    input logic                          i_hresp
);

  localparam logic [WRAM_ADDR_W-1:0] LAST_REC_ROW = WRAM_ADDR_W'(REC_ROWS - 1);
  localparam int unsigned WORD_INDEX_W = $clog2(REC_WORDS);
  localparam int unsigned BURST_INDEX_W = WORD_INDEX_W - 4;
  localparam int unsigned BURSTS = (REC_WORDS + 15) / 16;

  // Bus and work RAM outputs of both copies
  logic ram_req_a;
  logic ram_req_b;
  logic ram_we_a;
  logic ram_we_b;
  logic [WRAM_ADDR_W-1:0] ram_addr_a;
  logic [WRAM_ADDR_W-1:0] ram_addr_b;
  logic [31:0] haddr_a;
  logic [31:0] haddr_b;
  logic [1:0] htrans_a;
  logic [1:0] htrans_b;
  logic hwrite_a;
  logic hwrite_b;
  logic [2:0] hburst_a;
  logic [2:0] hburst_b;
  logic [31:0] hwdata_a;
  logic [31:0] hwdata_b;

  igp_helper u_copy_a (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_cfg),
      .i_clear     (i_clear),
      .i_start     (i_start),
      .i_op        (i_op),
      .o_busy      (),
      .o_done      (),
      .o_status    (),
      .o_tag_code  (),
      .i_tag       (i_tag),
      .o_ram_req   (ram_req_a),
      .o_ram_we    (ram_we_a),
      .o_ram_addr  (ram_addr_a),
      .o_ram_wdata (),
      .o_ram_wmask (),
      .i_ram_gnt   (i_ram_gnt),
      .i_ram_rdata (i_ram_rdata_a),
      .o_lane_valid(),
      .o_lane      (),
      .o_lane_last (),
      .i_lane_ready(i_lane_ready),
      .o_haddr     (haddr_a),
      .o_htrans    (htrans_a),
      .o_hwrite    (hwrite_a),
      .o_hsize     (),
      .o_hburst    (hburst_a),
      .o_hprot     (),
      .o_hmastlock (),
      .o_hwdata    (hwdata_a),
      .i_hrdata    (i_hrdata),
      .i_hready    (i_hready),
      .i_hresp     (i_hresp),
      .o_recov_bus (),
      .o_fsm_err   ()
  );

  igp_helper u_copy_b (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_cfg),
      .i_clear     (i_clear),
      .i_start     (i_start),
      .i_op        (i_op),
      .o_busy      (),
      .o_done      (),
      .o_status    (),
      .o_tag_code  (),
      .i_tag       (i_tag),
      .o_ram_req   (ram_req_b),
      .o_ram_we    (ram_we_b),
      .o_ram_addr  (ram_addr_b),
      .o_ram_wdata (),
      .o_ram_wmask (),
      .i_ram_gnt   (i_ram_gnt),
      .i_ram_rdata (i_ram_rdata_b),
      .o_lane_valid(),
      .o_lane      (),
      .o_lane_last (),
      .i_lane_ready(i_lane_ready),
      .o_haddr     (haddr_b),
      .o_htrans    (htrans_b),
      .o_hwrite    (hwrite_b),
      .o_hsize     (),
      .o_hburst    (hburst_b),
      .o_hprot     (),
      .o_hmastlock (),
      .o_hwdata    (hwdata_b),
      .i_hrdata    (i_hrdata),
      .i_hready    (i_hready),
      .i_hresp     (i_hresp),
      .o_recov_bus (),
      .o_fsm_err   ()
  );

  // Reset in the first cycle, free afterwards
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;

  logic checking;
  assign checking = !init_r && i_rst_n;

  // A grant only to a request. Read data is the same in both copies only in the cycle
  // after a granted read of a record row, and free otherwise.
  logic record_read_r;

  always_ff @(posedge i_clk) begin
    record_read_r <= ram_req_a && !ram_we_a && i_ram_gnt && (ram_addr_a <= LAST_REC_ROW);
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (i_ram_gnt) assume (ram_req_a);
    if (!init_r && record_read_r) assume (i_ram_rdata_a == i_ram_rdata_b);
  end

  // Both copies drive the same bus and work RAM requests
  a_same_hwdata :
  assert property (@(posedge i_clk) !checking || (hwdata_a == hwdata_b));
  a_same_bus :
  assert property (@(posedge i_clk) !checking || ((haddr_a == haddr_b) && (htrans_a == htrans_b) &&
      (hwrite_a == hwrite_b) && (hburst_a == hburst_b)));
  a_same_ram :
  assert property (@(posedge i_clk) !checking || ((ram_req_a == ram_req_b) &&
      (ram_we_a == ram_we_b) && (ram_addr_a == ram_addr_b)));

  // Reads and writes stay in the record rows
  a_record_rows :
  assert property (@(posedge i_clk) !checking || !ram_req_a || (ram_addr_a <= LAST_REC_ROW));

  // Induction strengthening: the word of an open burst, a fetched word and a pending row
  // write lie in the record. Between bursts the beat count may still be that of a long one.
  logic burst_open;
  assign burst_open = (u_copy_a.u_ahb_mgr.fsm_r & 5'b11100) != '0;

  a_fetch_rows :
  assert property (@(posedge i_clk) !checking || (
      (u_copy_a.u_ahb_mgr.burst_r <= BURST_INDEX_W'(BURSTS - 1)) &&
      (!burst_open ||
      ({u_copy_a.u_ahb_mgr.burst_r, u_copy_a.u_ahb_mgr.beat_r} < WORD_INDEX_W'(REC_WORDS))) &&
      (u_copy_a.u_ahb_mgr.data_word_r < WORD_INDEX_W'(REC_WORDS)) &&
      (!u_copy_a.wreq_r || (u_copy_a.waddr_r <= LAST_REC_ROW))));

  // Induction strengthening: the read-ahead stays below its last row
  a_reader_rows :
  assert property (@(posedge i_clk) !checking || ((u_copy_a.u_reader.last_row_r <= LAST_REC_ROW) &&
      (!u_copy_a.u_reader.hold_r || (u_copy_a.u_reader.next_row_r <= u_copy_a.u_reader.last_row_r))));

  // Induction strengthening: both copies hold the same state
  a_same_helper :
  assert property (@(posedge i_clk) !checking || (
      (u_copy_a.fsm_r == u_copy_b.fsm_r) &&
      (u_copy_a.op_r == u_copy_b.op_r) &&
      (u_copy_a.status_r == u_copy_b.status_r) &&
      (u_copy_a.launched_r == u_copy_b.launched_r) &&
      (u_copy_a.row_r == u_copy_b.row_r) &&
      (u_copy_a.wreq_r == u_copy_b.wreq_r) &&
      (u_copy_a.waddr_r == u_copy_b.waddr_r) &&
      (u_copy_a.wdata_r == u_copy_b.wdata_r) &&
      (u_copy_a.wmask_r == u_copy_b.wmask_r) &&
      (u_copy_a.low_word_r == u_copy_b.low_word_r) &&
      (u_copy_a.header_r == u_copy_b.header_r) &&
      (u_copy_a.half_r == u_copy_b.half_r) &&
      (u_copy_a.tag_equal_r == u_copy_b.tag_equal_r) &&
      (u_copy_a.tag_differ_r == u_copy_b.tag_differ_r) &&
      (u_copy_a.match_q == u_copy_b.match_q)));
  a_same_manager :
  assert property (@(posedge i_clk) !checking || (
      (u_copy_a.u_ahb_mgr.fsm_r == u_copy_b.u_ahb_mgr.fsm_r) &&
      (u_copy_a.u_ahb_mgr.write_r == u_copy_b.u_ahb_mgr.write_r) &&
      (u_copy_a.u_ahb_mgr.drain_r == u_copy_b.u_ahb_mgr.drain_r) &&
      (u_copy_a.u_ahb_mgr.burst_r == u_copy_b.u_ahb_mgr.burst_r) &&
      (u_copy_a.u_ahb_mgr.beat_r == u_copy_b.u_ahb_mgr.beat_r) &&
      (u_copy_a.u_ahb_mgr.retry_r == u_copy_b.u_ahb_mgr.retry_r) &&
      (u_copy_a.u_ahb_mgr.htrans_r == u_copy_b.u_ahb_mgr.htrans_r) &&
      (u_copy_a.u_ahb_mgr.haddr_r == u_copy_b.u_ahb_mgr.haddr_r) &&
      (u_copy_a.u_ahb_mgr.hburst_r == u_copy_b.u_ahb_mgr.hburst_r) &&
      (u_copy_a.u_ahb_mgr.hwdata_r == u_copy_b.u_ahb_mgr.hwdata_r) &&
      (u_copy_a.u_ahb_mgr.data_phase_r == u_copy_b.u_ahb_mgr.data_phase_r) &&
      (u_copy_a.u_ahb_mgr.data_word_r == u_copy_b.u_ahb_mgr.data_word_r) &&
      (u_copy_a.u_ahb_mgr.done_r == u_copy_b.u_ahb_mgr.done_r) &&
      (u_copy_a.u_ahb_mgr.error_r == u_copy_b.u_ahb_mgr.error_r)));
  a_same_reader :
  assert property (@(posedge i_clk) !checking || (
      (u_copy_a.u_reader.mem_r == u_copy_b.u_reader.mem_r) &&
      (u_copy_a.u_reader.wr_ptr_r == u_copy_b.u_reader.wr_ptr_r) &&
      (u_copy_a.u_reader.rd_ptr_r == u_copy_b.u_reader.rd_ptr_r) &&
      (u_copy_a.u_reader.count_r == u_copy_b.u_reader.count_r) &&
      (u_copy_a.u_reader.active_r == u_copy_b.u_reader.active_r) &&
      (u_copy_a.u_reader.next_row_r == u_copy_b.u_reader.next_row_r) &&
      (u_copy_a.u_reader.last_row_r == u_copy_b.u_reader.last_row_r) &&
      (u_copy_a.u_reader.head_row_r == u_copy_b.u_reader.head_row_r) &&
      (u_copy_a.u_reader.inflight_r == u_copy_b.u_reader.inflight_r) &&
      (u_copy_a.u_reader.hold_r == u_copy_b.u_reader.hold_r) &&
      (u_copy_a.u_reader.rewind_r == u_copy_b.u_reader.rewind_r) &&
      (u_copy_a.u_reader.rewind_row_r == u_copy_b.u_reader.rewind_row_r)));

  // A store beat with data, and a fetched row written to the work RAM
  always_ff @(posedge i_clk) begin
    if (checking) begin
      c_store_beat : cover (hwrite_a && (hwdata_a != '0) && (hwdata_a == hwdata_b));
      c_fetch_row : cover (ram_req_a && ram_we_a && (u_copy_a.op_r == HLP_FETCH));
    end
  end

endmodule
