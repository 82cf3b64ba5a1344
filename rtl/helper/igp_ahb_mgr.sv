// AHB-Lite record burst manager

module igp_ahb_mgr
  import igp_pkg::*;
#(
    parameter int unsigned WORD_INDEX_W  = $clog2(REC_WORDS),
    parameter int unsigned BURST_INDEX_W = WORD_INDEX_W - 4
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_clear,
    input  logic                     i_start,
    input  logic                     i_write,
    input  logic [             31:6] i_base,
    input  logic [              3:0] i_retry_limit,
    output logic                     o_idle,
    output logic                     o_done,
    output logic                     o_error,
    output logic                     o_rd_valid,
    output logic [ WORD_INDEX_W-1:0] o_rd_word,
    output logic [             31:0] o_rd_data,
    input  logic                     i_wr_ready,
    input  logic [             31:0] i_wr_data,
    output logic                     o_wr_pop,
    output logic                     o_restart,
    output logic [BURST_INDEX_W-1:0] o_burst,
    output logic [             31:0] o_haddr,
    output logic [              1:0] o_htrans,
    output logic                     o_hwrite,
    output logic [              2:0] o_hsize,
    output logic [              2:0] o_hburst,
    output logic [              3:0] o_hprot,
    output logic                     o_hmastlock,
    output logic [             31:0] o_hwdata,
    input  logic [             31:0] i_hrdata,
    input  logic                     i_hready,
    input  logic                     i_hresp,
    output logic                     o_fsm_err
);

  // Control states, one-hot
  typedef enum int unsigned {
    A_IDLE = 0,
    A_WAIT = 1,
    A_ADDR = 2,
    A_LAST = 3,
    A_ERR  = 4
  } state_index_e;
  localparam int unsigned NUM_STATES = 5;

  localparam logic [NUM_STATES-1:0] FSM_IDLE = NUM_STATES'(1) << A_IDLE;
  localparam logic [NUM_STATES-1:0] FSM_WAIT = NUM_STATES'(1) << A_WAIT;
  localparam logic [NUM_STATES-1:0] FSM_ADDR = NUM_STATES'(1) << A_ADDR;
  localparam logic [NUM_STATES-1:0] FSM_LAST = NUM_STATES'(1) << A_LAST;
  localparam logic [NUM_STATES-1:0] FSM_ERR = NUM_STATES'(1) << A_ERR;

  // Bus encodings
  localparam logic [1:0] HTRANS_IDLE = 2'b00;
  localparam logic [1:0] HTRANS_BUSY = 2'b01;
  localparam logic [1:0] HTRANS_NONSEQ = 2'b10;
  localparam logic [1:0] HTRANS_SEQ = 2'b11;
  localparam logic [2:0] HBURST_INCR8 = 3'b101;
  localparam logic [2:0] HBURST_INCR16 = 3'b111;
  localparam logic [2:0] HSIZE_WORD = 3'b010;
  localparam logic [3:0] HPROT_DATA_PRIV = 4'b0011;

  // 18 bursts of 16 words, then one of 8
  localparam int unsigned BEAT_W = WORD_INDEX_W - BURST_INDEX_W;
  localparam int unsigned LONG_BEATS = 1 << BEAT_W;
  localparam int unsigned BURSTS = (REC_WORDS + LONG_BEATS - 1) / LONG_BEATS;
  localparam int unsigned SHORT_BEATS = REC_WORDS - (BURSTS - 1) * LONG_BEATS;
  localparam logic [BURST_INDEX_W-1:0] LAST_BURST = BURST_INDEX_W'(BURSTS - 1);

  logic [NUM_STATES-1:0] fsm_r;
  logic [NUM_STATES-1:0] fsm_nxt;

  logic write_r;
  logic write_nxt;
  logic drain_r;
  logic drain_nxt;
  logic [BURST_INDEX_W-1:0] burst_r;
  logic [BURST_INDEX_W-1:0] burst_nxt;
  logic [BEAT_W-1:0] beat_r;
  logic [BEAT_W-1:0] beat_nxt;
  logic [3:0] retry_r;
  logic [3:0] retry_nxt;
  logic [1:0] htrans_r;
  logic [1:0] htrans_nxt;
  logic [31:0] haddr_r;
  logic [31:0] haddr_nxt;
  logic [2:0] hburst_r;
  logic [2:0] hburst_nxt;
  logic [31:0] hwdata_r;
  logic [31:0] hwdata_nxt;
  logic data_phase_r;
  logic data_phase_nxt;
  logic [WORD_INDEX_W-1:0] data_word_r;
  logic [WORD_INDEX_W-1:0] data_word_nxt;
  logic done_r;
  logic done_nxt;
  logic error_r;
  logic error_nxt;

  logic draining;
  logic last_beat;
  logic addr_accept;
  logic data_ok;
  logic error_first;
  logic burst_go;
  logic [BEAT_W-1:0] final_beat;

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

  assign draining = drain_r || i_clear;
  assign final_beat = (burst_r == LAST_BURST) ? BEAT_W'(SHORT_BEATS - 1) : BEAT_W'(LONG_BEATS - 1);
  assign last_beat = beat_r == final_beat;

  // Bus events of this cycle
  assign addr_accept = fsm_r[A_ADDR] && i_hready;
  assign data_ok = data_phase_r && i_hready && !i_hresp;
  assign error_first = data_phase_r && !i_hready && i_hresp;
  assign burst_go = fsm_r[A_WAIT] && !draining && (!write_r || i_wr_ready);

  // Beat results for the helper
  assign o_rd_valid = data_ok && !write_r && !draining;
  assign o_rd_word = data_word_r;
  assign o_rd_data = i_hrdata;
  assign o_wr_pop = addr_accept && write_r && !draining;
  assign o_restart = fsm_r[A_ERR] && i_hready && !draining && (retry_r < i_retry_limit);
  assign o_burst = burst_r;

  always_comb begin
    fsm_nxt = fsm_r;
    write_nxt = write_r;
    drain_nxt = drain_r;
    burst_nxt = burst_r;
    beat_nxt = beat_r;
    retry_nxt = retry_r;
    htrans_nxt = htrans_r;
    haddr_nxt = haddr_r;
    hburst_nxt = hburst_r;
    hwdata_nxt = hwdata_r;
    data_phase_nxt = data_phase_r;
    data_word_nxt = data_word_r;
    done_nxt = 1'b0;
    error_nxt = 1'b0;

    // A clear lets a burst in flight finish
    if (i_clear && !fsm_r[A_IDLE]) begin
      drain_nxt = 1'b1;
    end

    if (fsm_r[A_IDLE] && i_start && !i_clear) begin
      write_nxt = i_write;
      burst_nxt = '0;
      retry_nxt = '0;
      fsm_nxt   = FSM_WAIT;
    end

    if (fsm_r[A_WAIT] && draining) begin
      drain_nxt = 1'b0;
      fsm_nxt   = FSM_IDLE;
    end

    // Open a burst with its first address
    if (burst_go) begin
      beat_nxt = '0;
      htrans_nxt = HTRANS_NONSEQ;
      haddr_nxt = {i_base + (26)'(burst_r), 6'b0};
      hburst_nxt = (burst_r == LAST_BURST) ? HBURST_INCR8 : HBURST_INCR16;
      fsm_nxt = FSM_ADDR;
    end

    // Address of beat n+1 goes out during the data phase of beat n
    if (addr_accept) begin
      data_phase_nxt = 1'b1;
      data_word_nxt = {burst_r, beat_r};
      hwdata_nxt = (write_r && !draining) ? i_wr_data : '0;
      if (last_beat) begin
        htrans_nxt = HTRANS_IDLE;
        fsm_nxt = FSM_LAST;
      end else begin
        beat_nxt   = beat_r + 1'b1;
        htrans_nxt = HTRANS_SEQ;
        haddr_nxt  = haddr_r + 32'd4;
      end
    end else if (fsm_r[A_LAST] && i_hready) begin
      data_phase_nxt = 1'b0;
      hwdata_nxt = '0;
      if (draining) begin
        drain_nxt = 1'b0;
        fsm_nxt   = FSM_IDLE;
      end else if (burst_r == LAST_BURST) begin
        done_nxt = 1'b1;
        fsm_nxt  = FSM_IDLE;
      end else begin
        burst_nxt = burst_r + 1'b1;
        retry_nxt = '0;
        fsm_nxt   = FSM_WAIT;
      end
    end

    // Drive IDLE in the second cycle of an ERROR response
    if (error_first && (fsm_r[A_ADDR] || fsm_r[A_LAST])) begin
      htrans_nxt = HTRANS_IDLE;
      fsm_nxt = FSM_ERR;
    end

    // Restart the burst or give up after the retry limit
    if (fsm_r[A_ERR] && i_hready) begin
      data_phase_nxt = 1'b0;
      hwdata_nxt = '0;
      if (draining) begin
        drain_nxt = 1'b0;
        fsm_nxt   = FSM_IDLE;
      end else if (retry_r < i_retry_limit) begin
        retry_nxt = retry_r + 1'b1;
        fsm_nxt   = FSM_WAIT;
      end else begin
        done_nxt  = 1'b1;
        error_nxt = 1'b1;
        fsm_nxt   = FSM_IDLE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= 1'b0;
      drain_r <= 1'b0;
      burst_r <= '0;
      beat_r <= '0;
      retry_r <= '0;
      htrans_r <= HTRANS_IDLE;
      haddr_r <= '0;
      hburst_r <= HBURST_INCR16;
      hwdata_r <= '0;
      data_phase_r <= 1'b0;
      data_word_r <= '0;
      done_r <= 1'b0;
      error_r <= 1'b0;
    end else begin
      write_r <= write_nxt;
      drain_r <= drain_nxt;
      burst_r <= burst_nxt;
      beat_r <= beat_nxt;
      retry_r <= retry_nxt;
      htrans_r <= htrans_nxt;
      haddr_r <= haddr_nxt;
      hburst_r <= hburst_nxt;
      hwdata_r <= hwdata_nxt;
      data_phase_r <= data_phase_nxt;
      data_word_r <= data_word_nxt;
      done_r <= done_nxt;
      error_r <= error_nxt;
    end
  end

  assign o_idle = fsm_r[A_IDLE];
  assign o_done = done_r;
  assign o_error = error_r;

  assign o_haddr = haddr_r;
  assign o_htrans = htrans_r;
  assign o_hwrite = write_r;
  assign o_hsize = HSIZE_WORD;
  assign o_hburst = hburst_r;
  assign o_hprot = HPROT_DATA_PRIV;
  assign o_hmastlock = 1'b0;
  assign o_hwdata = hwdata_r;

  assign o_fsm_err = (fsm_r == '0) || ((fsm_r & (fsm_r - 1'b1)) != '0);

`ifndef SYNTHESIS
  // Antecedents that span an edge also check the reset, because a reset held low for one
  // edge only has risen again before the assertions run at that edge

  // Address and control hold while HREADY is low, except for the cancel after ERROR
  a_addr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (o_htrans != HTRANS_IDLE) && !i_hready && !i_hresp |=>
      $stable(
      o_htrans
  ) && $stable(
      o_haddr
  ) && $stable(
      o_hburst
  ) && $stable(
      o_hwrite
  ));

  // A data phase is open only behind an accepted address
  a_data_phase_in_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (fsm_r[A_IDLE] || fsm_r[A_WAIT]) |-> !data_phase_r);

  // Write data holds through wait states
  a_wdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && data_phase_r && !i_hready |=> $stable(
      o_hwdata
  ));

  // Beats after the first are SEQ at the next word
  a_seq_increment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (o_htrans != HTRANS_IDLE) && i_hready ##1 (o_htrans == HTRANS_SEQ) |->
      (o_haddr == $past(
      o_haddr
  ) + 32'd4) && $stable(
      o_hburst
  ));

  // Bursts stay inside one 1 KB page and never use BUSY
  a_no_page_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_htrans == HTRANS_SEQ) |-> (o_haddr[9:0] != 10'd0));
  a_no_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_htrans != HTRANS_BUSY);

  // IDLE follows the first cycle of an ERROR response
  a_idle_after_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && error_first |=> (o_htrans == HTRANS_IDLE));

  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_fsm_err);

  // A data phase follows an accepted address and lasts until HREADY
  a_data_phase_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) && data_phase_r |-> $past(
      (o_htrans[1] && i_hready) || (data_phase_r && !i_hready)
  ));

  // Each burst opens at its own 64-byte block, restarted at most the retry limit of times.
  // Settings may change once a clear has cut the transfer short, so a drain is not checked.
  a_burst_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_htrans == HTRANS_NONSEQ) && !drain_r |-> (o_haddr == {i_base + 26'(burst_r), 6'b0}) &&
      (retry_r <= i_retry_limit));

  // Every address phase falls inside the record's words. A clear may change the base
  // under a draining burst, so the word index is checked as well.
  localparam int unsigned RECORD_BYTES = 4 * REC_WORDS;

  a_record_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_htrans != HTRANS_IDLE) && !drain_r |-> ((o_haddr - {i_base, 6'b0}) < RECORD_BYTES));
  a_record_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_htrans != HTRANS_IDLE) |-> ({burst_r, beat_r} < WORD_INDEX_W'(REC_WORDS)));

  // Beats accepted during a clear carry zero write data
  a_drain_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && addr_accept && draining |=> (o_hwdata == '0));

  // Write data only in the data phase of a write
  a_wdata_in_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_hwdata != '0) |-> data_phase_r && write_r);

  // A transfer ends after the last burst, or after one ERROR more than the retry limit
  a_done_last_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done && !o_error |-> (burst_r == LAST_BURST));
  a_error_after_retries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done && o_error |-> (retry_r == i_retry_limit));
`endif

endmodule
