// Igil-PUF helper-data manager

module igp_helper
  import igp_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  config_t                        i_cfg,
    input  logic                           i_clear,
    input  logic                           i_start,
    input  helper_op_e                     i_op,
    output logic                           o_busy,
    output logic                           o_done,
    output unit_status_e                   o_status,
    output code_e                          o_tag_code,
    input  logic         [      TAG_W-1:0] i_tag,
    output logic                           o_ram_req,
    output logic                           o_ram_we,
    output logic         [WRAM_ADDR_W-1:0] o_ram_addr,
    output logic         [WRAM_DATA_W-1:0] o_ram_wdata,
    output logic         [WRAM_DATA_W-1:0] o_ram_wmask,
    input  logic                           i_ram_gnt,
    input  logic         [WRAM_DATA_W-1:0] i_ram_rdata,
    output logic                           o_lane_valid,
    output logic         [     LANE_W-1:0] o_lane,
    output logic                           o_lane_last,
    input  logic                           i_lane_ready,
    output logic         [           31:0] o_haddr,
    output logic         [            1:0] o_htrans,
    output logic                           o_hwrite,
    output logic         [            2:0] o_hsize,
    output logic         [            2:0] o_hburst,
    output logic         [            3:0] o_hprot,
    output logic                           o_hmastlock,
    output logic         [           31:0] o_hwdata,
    input  logic         [           31:0] i_hrdata,
    input  logic                           i_hready,
    input  logic                           i_hresp,
    output logic                           o_recov_bus,
    output logic                           o_fsm_err
);

  // Control states, one-hot
  typedef enum int unsigned {
    H_IDLE   = 0,
    H_WRITE  = 1,
    H_BUS    = 2,
    H_FLUSH  = 3,
    H_STREAM = 4,
    H_CHECK  = 5,
    H_DONE   = 6
  } state_index_e;
  localparam int unsigned NUM_STATES = 7;

  localparam logic [NUM_STATES-1:0] FSM_IDLE = NUM_STATES'(1) << H_IDLE;
  localparam logic [NUM_STATES-1:0] FSM_WRITE = NUM_STATES'(1) << H_WRITE;
  localparam logic [NUM_STATES-1:0] FSM_BUS = NUM_STATES'(1) << H_BUS;
  localparam logic [NUM_STATES-1:0] FSM_FLUSH = NUM_STATES'(1) << H_FLUSH;
  localparam logic [NUM_STATES-1:0] FSM_STREAM = NUM_STATES'(1) << H_STREAM;
  localparam logic [NUM_STATES-1:0] FSM_CHECK = NUM_STATES'(1) << H_CHECK;
  localparam logic [NUM_STATES-1:0] FSM_DONE = NUM_STATES'(1) << H_DONE;

  // Record layout: header word, then the tag up to the end of row 3
  localparam int unsigned WORD_INDEX_W = $clog2(REC_WORDS);
  localparam int unsigned BURST_INDEX_W = WORD_INDEX_W - 4;
  localparam int unsigned ROWS_PER_BURST = 8;
  localparam int unsigned HALF_W = WRAM_DATA_W / 2;
  localparam int unsigned TAG_ROWS = REC_SYM_ROW0;
  localparam logic [WRAM_ADDR_W-1:0] LAST_TAG_ROW = WRAM_ADDR_W'(TAG_ROWS - 1);
  localparam logic [WRAM_ADDR_W-1:0] LAST_REC_ROW = WRAM_ADDR_W'(REC_ROWS - 1);
  localparam logic [WRAM_DATA_W-1:0] LOW_HALF = {{HALF_W{1'b0}}, {HALF_W{1'b1}}};
  localparam logic [WRAM_DATA_W-1:0] HIGH_HALF = {{HALF_W{1'b1}}, {HALF_W{1'b0}}};
  localparam logic [WRAM_DATA_W-1:0] FULL_ROW = '1;
  localparam int unsigned READ_DEPTH = 4;

  logic [NUM_STATES-1:0] fsm_r;
  logic [NUM_STATES-1:0] fsm_nxt;

  helper_op_e op_r;
  helper_op_e op_nxt;
  logic [3:0] status_q;
  unit_status_e status_r;
  unit_status_e status_nxt;
  logic launched_r;
  logic launched_nxt;
  logic [WRAM_ADDR_W-1:0] row_r;
  logic [WRAM_ADDR_W-1:0] row_nxt;
  logic wreq_r;
  logic wreq_nxt;
  logic [WRAM_ADDR_W-1:0] waddr_r;
  logic [WRAM_ADDR_W-1:0] waddr_nxt;
  logic [WRAM_DATA_W-1:0] wdata_r;
  logic [WRAM_DATA_W-1:0] wdata_nxt;
  logic [WRAM_DATA_W-1:0] wmask_r;
  logic [WRAM_DATA_W-1:0] wmask_nxt;
  logic [HALF_W-1:0] low_word_r;
  logic [HALF_W-1:0] low_word_nxt;
  logic [HALF_W-1:0] header_r;
  logic [HALF_W-1:0] header_nxt;
  logic half_r;
  logic half_nxt;
  (* keep *) logic tag_equal_r;
  logic tag_equal_nxt;
  (* keep *) logic tag_differ_r;
  logic tag_differ_nxt;
  (* keep *) logic row_equal;
  (* keep *) logic row_differ;
  logic [1:0] match_q;
  logic [1:0] match_nxt;

  logic start;
  logic mgr_start;
  logic mgr_idle;
  logic mgr_done;
  logic mgr_error;
  logic mgr_rd_valid;
  logic [WORD_INDEX_W-1:0] mgr_rd_word;
  logic [31:0] mgr_rd_data;
  logic mgr_wr_ready;
  logic [31:0] mgr_wr_data;
  logic mgr_wr_pop;
  logic mgr_restart;
  logic [BURST_INDEX_W-1:0] mgr_burst;
  logic mgr_fsm_err;

  logic reader_start;
  logic [WRAM_ADDR_W-1:0] reader_last_row;
  logic reader_pop;
  logic reader_valid;
  logic reader_full;
  logic [WRAM_DATA_W-1:0] reader_head;
  logic [WRAM_ADDR_W-1:0] reader_head_row;
  logic reader_busy;
  logic reader_req;
  logic [WRAM_ADDR_W-1:0] reader_addr;
  logic [WRAM_ADDR_W-1:0] rewind_row;

  logic lane_pop;
  logic check_pop;
  logic write_free;
  logic [WRAM_DATA_W-1:0] digest_mask;
  logic [WRAM_DATA_W-1:0] tag_row;
  logic [WRAM_DATA_W-1:0] tag_mask;
  logic [WRAM_DATA_W-1:0] write_row;
  logic [WRAM_DATA_W-1:0] write_mask;
  logic [HALF_W-1:0] source_header;

  // Control state flops
  igp_flop #(
      .WIDTH      (NUM_STATES),
      .RESET_VALUE(FSM_IDLE)
  ) u_fsm (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (fsm_nxt),
      .o_q    (fsm_r)
  );

  // Status and tag match code flops
  igp_flop #(
      .WIDTH      (4),
      .RESET_VALUE(UNIT_OK)
  ) u_status (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (status_nxt),
      .o_q    (status_q)
  );

  assign status_r = unit_status_e'(status_q);

  igp_flop #(
      .WIDTH      (2),
      .RESET_VALUE(CODE_BAD)
  ) u_match (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (match_nxt),
      .o_q    (match_q)
  );

  assign start = fsm_r[H_IDLE] && i_start && !i_clear;

  // AHB-Lite bursts, started once a cleared burst has drained
  assign mgr_start = fsm_r[H_BUS] && !launched_r && mgr_idle;

  igp_ahb_mgr #(
      .WORD_INDEX_W (WORD_INDEX_W),
      .BURST_INDEX_W(BURST_INDEX_W)
  ) u_ahb_mgr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_start      (mgr_start),
      .i_write      (op_r == HLP_STORE),
      .i_base       (i_cfg.nvm_base),
      .i_retry_limit(i_cfg.bus_retry),
      .o_idle       (mgr_idle),
      .o_done       (mgr_done),
      .o_error      (mgr_error),
      .o_rd_valid   (mgr_rd_valid),
      .o_rd_word    (mgr_rd_word),
      .o_rd_data    (mgr_rd_data),
      .i_wr_ready   (mgr_wr_ready),
      .i_wr_data    (mgr_wr_data),
      .o_wr_pop     (mgr_wr_pop),
      .o_restart    (mgr_restart),
      .o_burst      (mgr_burst),
      .o_haddr      (o_haddr),
      .o_htrans     (o_htrans),
      .o_hwrite     (o_hwrite),
      .o_hsize      (o_hsize),
      .o_hburst     (o_hburst),
      .o_hprot      (o_hprot),
      .o_hmastlock  (o_hmastlock),
      .o_hwdata     (o_hwdata),
      .i_hrdata     (i_hrdata),
      .i_hready     (i_hready),
      .i_hresp      (i_hresp),
      .o_fsm_err    (mgr_fsm_err)
  );

  // Record rows read ahead for the digest, the tag check and the store
  assign reader_start = start && ((i_op == HLP_DIGEST) || (i_op == HLP_TAG_CHECK) ||
      (i_op == HLP_STORE));
  assign reader_last_row = (i_op == HLP_TAG_CHECK) ? LAST_TAG_ROW : LAST_REC_ROW;
  assign rewind_row = WRAM_ADDR_W'(mgr_burst) * WRAM_ADDR_W'(ROWS_PER_BURST);

  igp_rec_reader #(
      .DEPTH(READ_DEPTH)
  ) u_reader (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_clear),
      .i_start     (reader_start),
      .i_last_row  (reader_last_row),
      .i_rewind    (mgr_restart && fsm_r[H_BUS] && (op_r == HLP_STORE)),
      .i_rewind_row(rewind_row),
      .i_pop       (reader_pop),
      .o_valid     (reader_valid),
      .o_full      (reader_full),
      .o_head      (reader_head),
      .o_head_row  (reader_head_row),
      .o_busy      (reader_busy),
      .o_ram_req   (reader_req),
      .o_ram_addr  (reader_addr),
      .i_ram_gnt   (i_ram_gnt && !wreq_r),
      .i_ram_rdata (i_ram_rdata)
  );

  // Open a store burst only with a full buffer. A burst cannot pause without BUSY, and the
  // buffer refills two words per RAM read while the bus takes one per beat.
  assign mgr_wr_ready = reader_full && !half_r;
  assign mgr_wr_data  = half_r ? reader_head[WRAM_DATA_W-1:HALF_W] : reader_head[HALF_W-1:0];

  // Digest lanes with the tag field forced to zero
  always_comb begin
    if (reader_head_row == '0) begin
      digest_mask = LOW_HALF;
    end else if (reader_head_row <= LAST_TAG_ROW) begin
      digest_mask = '0;
    end else begin
      digest_mask = FULL_ROW;
    end
  end

  assign o_lane_valid = fsm_r[H_STREAM] && reader_valid;
  assign o_lane = reader_head & digest_mask;
  assign o_lane_last = reader_head_row == LAST_REC_ROW;
  assign lane_pop = o_lane_valid && i_lane_ready;

  // Tag bits of a row, tag byte i at record byte 4 + i
  always_comb begin
    tag_row  = '0;
    tag_mask = FULL_ROW;
    case (reader_head_row[1:0])
      2'd0: begin
        tag_row  = {i_tag[HALF_W-1:0], {HALF_W{1'b0}}};
        tag_mask = HIGH_HALF;
      end
      2'd1: tag_row = i_tag[HALF_W+:WRAM_DATA_W];
      2'd2: tag_row = i_tag[HALF_W+WRAM_DATA_W+:WRAM_DATA_W];
      default: tag_row = i_tag[HALF_W+2*WRAM_DATA_W+:WRAM_DATA_W];
    endcase
  end

  assign check_pop = fsm_r[H_CHECK] && reader_valid;

  // Compare each tag row twice, for equality and for a difference, in kept nets and
  // registers. Synthesis must not share the two, so that an upset in either one gives a
  // code that is neither good nor bad.
  assign row_equal  = (reader_head & tag_mask) == (tag_row & tag_mask);
  assign row_differ = |((reader_head ^ tag_row) & tag_mask);

  assign reader_pop = lane_pop || check_pop || (mgr_wr_pop && half_r);

  // Header word of the selected response source
  assign source_header = i_cfg.ro_source ? REC_HEADER_RO : REC_HEADER;

  // Rows 0 to 3 written by the header and tag operations
  always_comb begin
    write_row  = '0;
    write_mask = FULL_ROW;
    if (op_r == HLP_TAG_WRITE) begin
      case (row_r[1:0])
        2'd0: begin
          write_row  = {i_tag[HALF_W-1:0], {HALF_W{1'b0}}};
          write_mask = HIGH_HALF;
        end
        2'd1: write_row = i_tag[HALF_W+:WRAM_DATA_W];
        2'd2: write_row = i_tag[HALF_W+WRAM_DATA_W+:WRAM_DATA_W];
        default: write_row = i_tag[HALF_W+2*WRAM_DATA_W+:WRAM_DATA_W];
      endcase
    end else if (row_r == '0) begin
      write_row = {{HALF_W{1'b0}}, source_header};
    end
  end

  assign write_free = !wreq_r || i_ram_gnt;

  // Work RAM port: one write register, or the reader
  assign o_ram_req = wreq_r || reader_req;
  assign o_ram_we = wreq_r;
  assign o_ram_addr = wreq_r ? waddr_r : reader_addr;
  assign o_ram_wdata = wdata_r;
  assign o_ram_wmask = wmask_r;

  always_comb begin
    fsm_nxt = fsm_r;
    op_nxt = op_r;
    status_nxt = status_r;
    launched_nxt = launched_r;
    row_nxt = row_r;
    wreq_nxt = wreq_r && !i_ram_gnt;
    waddr_nxt = waddr_r;
    wdata_nxt = wdata_r;
    wmask_nxt = wmask_r;
    low_word_nxt = low_word_r;
    header_nxt = header_r;
    half_nxt = half_r;
    tag_equal_nxt = tag_equal_r;
    tag_differ_nxt = tag_differ_r;
    match_nxt = match_q;

    // Start an operation
    if (start) begin
      op_nxt = i_op;
      status_nxt = UNIT_OK;
      launched_nxt = 1'b0;
      row_nxt = '0;
      half_nxt = 1'b0;
      tag_equal_nxt = 1'b1;
      tag_differ_nxt = 1'b0;
      match_nxt = CODE_BAD;
      header_nxt = '0;
      case (i_op)
        HLP_HEADER, HLP_TAG_WRITE: fsm_nxt = FSM_WRITE;
        HLP_FETCH, HLP_STORE: fsm_nxt = FSM_BUS;
        HLP_DIGEST: fsm_nxt = FSM_STREAM;
        HLP_TAG_CHECK: fsm_nxt = FSM_CHECK;
        default: fsm_nxt = FSM_DONE;
      endcase
    end

    // Write rows 0 to 3, one per grant
    if (fsm_r[H_WRITE] && write_free) begin
      if (row_r <= LAST_TAG_ROW) begin
        wreq_nxt  = 1'b1;
        waddr_nxt = row_r;
        wdata_nxt = write_row;
        wmask_nxt = write_mask;
        row_nxt   = row_r + 1'b1;
      end else begin
        fsm_nxt = FSM_DONE;
      end
    end

    if (mgr_start) begin
      launched_nxt = 1'b1;
    end

    // Fetch: pair the words into rows and keep the header word
    if (mgr_rd_valid && fsm_r[H_BUS]) begin
      if (!mgr_rd_word[0]) begin
        low_word_nxt = mgr_rd_data;
        if (mgr_rd_word == '0) begin
          header_nxt = mgr_rd_data;
        end
      end else begin
        wreq_nxt  = 1'b1;
        waddr_nxt = WRAM_ADDR_W'(mgr_rd_word[WORD_INDEX_W-1:1]);
        wdata_nxt = {mgr_rd_data, low_word_r};
        wmask_nxt = FULL_ROW;
      end
    end

    // Store: step through the halves of the head row
    if (mgr_wr_pop) begin
      half_nxt = !half_r;
    end
    if (mgr_restart) begin
      half_nxt = 1'b0;
    end

    // Bus finished: bus error first, then the header
    if (fsm_r[H_BUS] && mgr_done) begin
      if (mgr_error) begin
        status_nxt = UNIT_BUS;
      end
      fsm_nxt = FSM_FLUSH;
    end

    if (fsm_r[H_FLUSH] && !wreq_r) begin
      if ((op_r == HLP_FETCH) && (status_r == UNIT_OK) && (header_r != source_header)) begin
        status_nxt = UNIT_HEADER;
      end
      fsm_nxt = FSM_DONE;
    end

    // Digest: done with the lane of the last row
    if (lane_pop && o_lane_last) begin
      fsm_nxt = FSM_DONE;
    end

    // Tag check: every row compared, no early exit
    if (check_pop) begin
      tag_equal_nxt  = tag_equal_r && row_equal;
      tag_differ_nxt = tag_differ_r || row_differ;
      if (reader_head_row == LAST_TAG_ROW) begin
        match_nxt = {tag_differ_nxt, tag_equal_nxt};
        fsm_nxt   = FSM_DONE;
      end
    end

    if (fsm_r[H_DONE]) begin
      fsm_nxt = FSM_IDLE;
    end

    // Clear returns to idle and zeroes the datapath
    if (i_clear) begin
      fsm_nxt = FSM_IDLE;
      op_nxt = HLP_HEADER;
      status_nxt = UNIT_OK;
      launched_nxt = 1'b0;
      row_nxt = '0;
      wreq_nxt = 1'b0;
      waddr_nxt = '0;
      wdata_nxt = '0;
      wmask_nxt = '0;
      low_word_nxt = '0;
      header_nxt = '0;
      half_nxt = 1'b0;
      tag_equal_nxt = 1'b1;
      tag_differ_nxt = 1'b0;
      match_nxt = CODE_BAD;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_r <= HLP_HEADER;
      launched_r <= 1'b0;
      row_r <= '0;
      wreq_r <= 1'b0;
      waddr_r <= '0;
      wdata_r <= '0;
      wmask_r <= '0;
      low_word_r <= '0;
      header_r <= '0;
      half_r <= 1'b0;
      tag_equal_r <= 1'b1;
      tag_differ_r <= 1'b0;
    end else begin
      op_r <= op_nxt;
      launched_r <= launched_nxt;
      row_r <= row_nxt;
      wreq_r <= wreq_nxt;
      waddr_r <= waddr_nxt;
      wdata_r <= wdata_nxt;
      wmask_r <= wmask_nxt;
      low_word_r <= low_word_nxt;
      header_r <= header_nxt;
      half_r <= half_nxt;
      tag_equal_r <= tag_equal_nxt;
      tag_differ_r <= tag_differ_nxt;
    end
  end

  assign o_busy = !fsm_r[H_IDLE] || !mgr_idle || reader_busy || wreq_r;
  assign o_done = fsm_r[H_DONE];
  assign o_status = status_r;
  assign o_tag_code = code_e'(match_q);
  assign o_recov_bus = fsm_r[H_DONE] && (status_r == UNIT_BUS);
  // Only the bus settings and the source are used here
  logic unused_cfg;
  assign unused_cfg = ^{
    i_cfg.pwr_timeout,
    i_cfg.pwr_settle,
    i_cfg.pwr_off,
    i_cfg.health_hw_min,
    i_cfg.health_hw_max,
    i_cfg.health_stuck,
    i_cfg.age_enable,
    i_cfg.age_dwell,
    i_cfg.ro_gate,
    i_cfg.ro_class0_max,
    i_cfg.ro_t1,
    i_cfg.ro_t2,
    i_cfg.ro_t3,
    i_cfg.ro_window_min,
    i_cfg.ro_window_max
  };

  assign o_fsm_err = (fsm_r == '0) || ((fsm_r & (fsm_r - 1'b1)) != '0) || mgr_fsm_err;

`ifndef SYNTHESIS
  // Antecedents that span an edge also check the reset, because a reset held low for one
  // edge only has risen again before the assertions run at that edge

  // Work RAM requests hold until granted
  a_ram_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_rst_n && o_ram_req && !i_ram_gnt && !i_clear |=> o_ram_req && $stable(
      o_ram_addr
  ) && $stable(
      o_ram_we
  ) && $stable(
      o_ram_wdata
  ) && $stable(
      o_ram_wmask
  ));

  // A fetched row never waits behind another one. The fetch has the work RAM to itself, so
  // one write register is enough for rows that complete every second beat.
  a_row_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      mgr_rd_valid && mgr_rd_word[0] |-> write_free);

  // Reads and writes stay in the record rows, writes of the header and tag in rows 0 to 3
  a_ram_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ram_req |-> (o_ram_addr <= LAST_REC_ROW));
  a_header_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ram_req && o_ram_we && fsm_r[H_WRITE] |-> (o_ram_addr <= LAST_TAG_ROW));

  // Store data never runs dry inside a burst
  a_store_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) mgr_wr_pop |-> reader_valid);

  // Digest lanes hold while the Keccak unit is busy
  a_lane_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_rst_n && o_lane_valid && !i_lane_ready && !i_clear |=> o_lane_valid && $stable(
      o_lane
  ) && $stable(
      o_lane_last
  ));

  // The source holds through an operation, so the header written and the one checked agree
  a_source_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && !fsm_r[H_IDLE] && !fsm_r[H_DONE] |=> $stable(
      i_cfg.ro_source
  ));

  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_fsm_err);

  // Store beats carry a half of a buffered record row
  a_store_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      mgr_wr_pop |-> (reader_head_row <= LAST_REC_ROW));
`endif

endmodule
