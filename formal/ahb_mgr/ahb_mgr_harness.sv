// AHB-Lite manager proof

module ahb_mgr_harness
  import igp_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_clear,
    input logic        i_start,
    input logic        i_write,
    input logic [31:6] i_base,
    input logic [ 3:0] i_retry_limit,
    input logic        i_wr_ready,
    input logic [31:0] i_wr_data,
    input logic [31:0] i_hrdata,
    input logic        i_hready,
    input logic        i_hresp
);

  localparam int unsigned WORD_INDEX_W = $clog2(REC_WORDS);
  localparam int unsigned BURST_INDEX_W = WORD_INDEX_W - 4;
  localparam int unsigned BURSTS = (REC_WORDS + 15) / 16;
  localparam logic [1:0] HTRANS_IDLE = 2'b00;
  localparam logic [1:0] HTRANS_NONSEQ = 2'b10;
  localparam logic [1:0] HTRANS_SEQ = 2'b11;
  localparam logic [2:0] HBURST_INCR8 = 3'b101;
  localparam logic [2:0] HBURST_INCR16 = 3'b111;

  logic idle;
  logic done;
  logic error;
  logic [31:0] haddr;
  logic [1:0] htrans;
  logic hwrite;
  logic [2:0] hburst;
  logic [31:0] hwdata;

  igp_ahb_mgr u_mgr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_start      (i_start),
      .i_write      (i_write),
      .i_base       (i_base),
      .i_retry_limit(i_retry_limit),
      .o_idle       (idle),
      .o_done       (done),
      .o_error      (error),
      .o_rd_valid   (),
      .o_rd_word    (),
      .o_rd_data    (),
      .i_wr_ready   (i_wr_ready),
      .i_wr_data    (i_wr_data),
      .o_wr_pop     (),
      .o_restart    (),
      .o_burst      (),
      .o_haddr      (haddr),
      .o_htrans     (htrans),
      .o_hwrite     (hwrite),
      .o_hsize      (),
      .o_hburst     (hburst),
      .o_hprot      (),
      .o_hmastlock  (),
      .o_hwdata     (hwdata),
      .i_hrdata     (i_hrdata),
      .i_hready     (i_hready),
      .i_hresp      (i_hresp),
      .o_fsm_err    ()
  );

  // Reset in the first cycle, free afterwards
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;

  logic checking;
  assign checking = !init_r && i_rst_n;

  // Bus side: a data phase follows every accepted address until HREADY
  logic data_r;
  logic error_wait_r;
  logic active;
  logic accept;

  assign active = htrans[1];
  assign accept = active && i_hready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_r <= 1'b0;
      error_wait_r <= 1'b0;
    end else begin
      if (i_hready) begin
        data_r <= active;
      end
      error_wait_r <= i_hresp && !i_hready;
    end
  end

  // The subordinate answers an IDLE at once and gives ERROR as two cycles
  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (!data_r) assume (i_hready && !i_hresp);
    if (error_wait_r) assume (i_hresp && i_hready);
    if (i_hresp && i_hready) assume (error_wait_r);
  end

  // Settings and direction hold while a transfer runs
  logic [31:6] base_r;
  logic [3:0] limit_r;
  logic write_r;

  always_ff @(posedge i_clk) begin
    base_r  <= i_base;
    limit_r <= i_retry_limit;
    write_r <= i_write;
  end

  always_comb begin
    if (!init_r && !idle) begin
      assume ((i_base == base_r) && (i_retry_limit == limit_r) && (i_write == write_r));
    end
  end

  // Address phase of the previous cycle
  logic [1:0] htrans_r;
  logic [31:0] haddr_r;
  logic [2:0] hburst_r;
  logic hwrite_r;
  logic hready_r;
  logic hresp_r;
  logic checking_r;

  always_ff @(posedge i_clk) begin
    checking_r <= checking;
    htrans_r <= htrans;
    haddr_r  <= haddr;
    hburst_r <= hburst;
    hwrite_r <= hwrite;
    hready_r <= i_hready;
    hresp_r  <= i_hresp;
  end

  // Burst bookkeeping: bursts completed, beats accepted and ERROR responses of this burst
  logic [BURST_INDEX_W:0] bursts_r;
  logic [4:0] beats_r;
  logic [4:0] errors_r;
  logic last_data_r;
  logic [4:0] burst_beats;
  logic burst_ends;

  assign burst_beats = (bursts_r == (BURST_INDEX_W + 1)'(BURSTS - 1)) ? 5'd8 : 5'd16;
  assign burst_ends = last_data_r && data_r && i_hready && !i_hresp;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (idle && i_start)) begin
      bursts_r <= '0;
      beats_r <= '0;
      errors_r <= '0;
      last_data_r <= 1'b0;
    end else begin
      if (accept) begin
        beats_r <= (htrans == HTRANS_NONSEQ) ? 5'd1 : beats_r + 1'b1;
        last_data_r <= ((htrans == HTRANS_NONSEQ) ? 5'd1 : beats_r + 1'b1) == burst_beats;
      end else if (i_hready) begin
        last_data_r <= 1'b0;
      end
      if (burst_ends) begin
        bursts_r <= bursts_r + 1'b1;
        errors_r <= '0;
      end
      if (i_hresp && i_hready) begin
        errors_r <= errors_r + 1'b1;
      end
    end
  end

  // A data phase runs only behind an accepted address
  a_data_phase :
  assert property (@(posedge i_clk) !checking || (u_mgr.data_phase_r == data_r));

  // Address and control hold while HREADY is low, except for the IDLE in an ERROR response
  a_hold :
  assert property (@(posedge i_clk) !checking || !checking_r || !htrans_r[1] || hready_r ||
      (hresp_r ? (htrans == HTRANS_IDLE) : ((htrans == htrans_r) && (haddr == haddr_r) &&
      (hburst == hburst_r) && (hwrite == hwrite_r))));

  // Bursts in address order: each opens at its own 64-byte block and steps by one word
  a_nonseq_address :
  assert property (@(posedge i_clk) !checking || (htrans != HTRANS_NONSEQ) ||
      ((haddr == {base_r + 26'(bursts_r), 6'b0}) && (bursts_r < (BURST_INDEX_W + 1)'(BURSTS)) &&
      (hburst == ((bursts_r == (BURST_INDEX_W + 1)'(BURSTS - 1)) ? HBURST_INCR8 : HBURST_INCR16))));
  a_seq_address :
  assert property (@(posedge i_clk) !checking || !checking_r || (htrans != HTRANS_SEQ) ||
      ((haddr == haddr_r + (htrans_r[1] && hready_r ? 32'd4 : 32'd0)) && (beats_r < burst_beats) &&
      (beats_r != '0)));
  a_no_busy :
  assert property (@(posedge i_clk) !checking || (htrans != 2'b01));

  // Every address phase falls inside the record's words
  a_record_address :
  assert property (@(posedge i_clk) !checking || !htrans[1] ||
      ((haddr - {base_r, 6'b0}) < 4 * REC_WORDS));

  // A burst is restarted at most the retry limit of times, and then the transfer fails
  a_retry_bound :
  assert property (@(posedge i_clk) !checking || (htrans != HTRANS_NONSEQ) ||
      (errors_r <= 5'(limit_r)));
  a_error_done :
  assert property (@(posedge i_clk) !checking || !(done && error) ||
      (errors_r == 5'(limit_r) + 5'd1));

  // A transfer that ends without error moved every burst
  a_all_bursts :
  assert property (@(posedge i_clk) !checking || !(done && !error) ||
      (bursts_r == (BURST_INDEX_W + 1)'(BURSTS)));

  // Write data only in the data phase of a write, zero after a clear
  a_wdata :
  assert property (@(posedge i_clk) !checking || (hwdata == '0) || (data_r && hwrite));

  // Induction strengthening: the manager's state against the bus-side bookkeeping
  logic [4:0] fsm;
  logic [3:0] beat;
  logic [BURST_INDEX_W-1:0] burst;
  assign fsm = u_mgr.fsm_r;
  assign beat = u_mgr.beat_r;
  assign burst = u_mgr.burst_r;

  a_state_onehot :
  assert property (@(posedge i_clk) !checking || ($countones(fsm) == 1));
  a_state_idle :
  assert property (@(posedge i_clk) !checking || !(fsm[0] || fsm[1]) ||
      (!data_r && (htrans == HTRANS_IDLE) && (hwdata == '0)));
  a_state_addr :
  assert property (@(posedge i_clk) !checking || !fsm[2] || ((data_r == (beat != '0)) &&
      !last_data_r && (htrans == ((beat == '0) ? HTRANS_NONSEQ : HTRANS_SEQ)) &&
      (haddr == {base_r + 26'(burst), 6'b0} + {beat, 2'b00}) &&
      ((beat == '0) || (beats_r == 5'(beat))) &&
      (hburst == ((burst == BURST_INDEX_W'(BURSTS - 1)) ? HBURST_INCR8 : HBURST_INCR16))));
  a_state_last :
  assert property (@(posedge i_clk) !checking || !fsm[3] || (data_r && last_data_r &&
      (htrans == HTRANS_IDLE)));
  a_state_error :
  assert property (@(posedge i_clk) !checking || (fsm[4] == error_wait_r));
  a_state_error_bus :
  assert property (@(posedge i_clk) !checking || !fsm[4] || (data_r && (htrans == HTRANS_IDLE)));
  a_state_burst :
  assert property (@(posedge i_clk) !checking || fsm[0] || ((bursts_r == (BURST_INDEX_W + 1)'(burst)) &&
      (burst <= BURST_INDEX_W'(BURSTS - 1)) && (errors_r == 5'(u_mgr.retry_r)) &&
      (u_mgr.retry_r <= limit_r) && (hwrite == write_r) && (limit_r == i_retry_limit)));
  a_state_wdata :
  assert property (@(posedge i_clk) !checking || (hwdata == '0) || (u_mgr.write_r && !fsm[0]));

  // Beats accepted after a clear carry zero write data
  logic cleared_r;
  logic zero_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || idle) begin
      cleared_r <= 1'b0;
    end else if (i_clear) begin
      cleared_r <= 1'b1;
    end
    if (!i_rst_n) begin
      zero_beat_r <= 1'b0;
    end else if (accept) begin
      zero_beat_r <= cleared_r || i_clear;
    end
  end

  a_drain_flag :
  assert property (@(posedge i_clk) !checking || (idle ? !u_mgr.drain_r : (cleared_r == u_mgr.drain_r)));
  a_drain_zero :
  assert property (@(posedge i_clk) !checking || !(data_r && zero_beat_r) || (hwdata == '0));

  always_ff @(posedge i_clk) begin
    if (checking) begin
      c_drain : cover (data_r && zero_beat_r && u_mgr.write_r && (beats_r == 5'd3));
      c_restart : cover ((htrans == HTRANS_NONSEQ) && (errors_r == 5'd2) && i_hready);
      c_error_done : cover (done && error && (limit_r == 4'd1));
      c_second_burst : cover ((htrans == HTRANS_NONSEQ) && (bursts_r == 1) && (errors_r == 5'd0));
    end
  end

endmodule
