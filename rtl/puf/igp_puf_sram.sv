// PUF SRAM front end

module igp_puf_sram
  import igp_pkg::*;
#(
    parameter int unsigned DWELL_W = 16
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_age_enable,
    input  logic [   DWELL_W-1:0] i_age_dwell,
    input  logic                  i_clear,
    input  logic                  i_start,
    input  logic                  i_done,
    input  logic                  i_powered,
    input  logic                  i_pwr_req,
    input  logic                  i_room,
    output logic                  o_release,
    output logic                  o_capture,
    output logic                  o_write_back,
    output logic                  o_in_flight,
    output logic                  o_puf_cs,
    output logic                  o_puf_we,
    output logic [PUF_ADDR_W-1:0] o_puf_addr,
    output logic                  o_fsm_err
);

  typedef enum int unsigned {
    S_IDLE  = 0,
    S_READ  = 1,
    S_DWELL = 2
  } sram_state_e;
  localparam int unsigned NUM_S = 3;
  localparam logic [NUM_S-1:0] FSM_IDLE = NUM_S'(1) << S_IDLE;

  localparam int unsigned HOLD_W = 18;
  localparam logic [PUF_ADDR_W-1:0] LAST_WORD = PUF_ADDR_W'(PUF_WORDS - 1);
  localparam logic [PUF_ADDR_W:0] END_ADDR = (PUF_ADDR_W + 1)'(PUF_WORDS);

  logic [NUM_S-1:0] fsm_r;
  logic [NUM_S-1:0] fsm_nxt;

  logic [HOLD_W-1:0] hold_r;
  logic [HOLD_W-1:0] hold_nxt;
  logic age_r;
  logic age_nxt;
  logic cs_r;
  logic cs_nxt;
  logic we_r;
  logic we_nxt;
  logic [PUF_ADDR_W-1:0] addr_r;
  logic [PUF_ADDR_W-1:0] addr_nxt;
  logic [PUF_ADDR_W:0] next_addr_r;
  logic [PUF_ADDR_W:0] next_addr_nxt;
  logic [PUF_ADDR_W-1:0] sample_addr_r;
  logic [PUF_ADDR_W-1:0] sample_addr_nxt;
  logic capture_r;

  logic start;
  logic wipe;
  logic active;
  logic reading;
  logic last_capture;
  logic last_write;
  logic read_end;
  logic dwell_end;
  logic write_back;
  logic issue;
  logic hold_up;
  logic hold_load;
  logic hold_down;

  // Control state flops
  igp_flop #(
      .WIDTH      (NUM_S),
      .RESET_VALUE(FSM_IDLE)
  ) u_fsm (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (fsm_nxt),
      .o_q    (fsm_r)
  );

  // Decode events. Reads wait for the handshake's powered phase.
  assign start = fsm_r[S_IDLE] && i_start;
  assign wipe = i_clear || start || i_done;
  assign active = fsm_r[S_READ] && i_powered;
  assign reading = cs_r && !we_r;
  assign last_capture = capture_r && !reading && (next_addr_r == END_ADDR);
  assign last_write = we_r && (addr_r == LAST_WORD);
  assign read_end = active && !age_r && last_capture;
  assign dwell_end = fsm_r[S_DWELL] && (hold_r == '0);

  // Read, then hold the request through the dwell with anti-aging on
  always_comb begin
    fsm_nxt = '0;
    if (fsm_r[S_IDLE]) begin
      if (i_start) begin
        fsm_nxt[S_READ] = 1'b1;
      end else begin
        fsm_nxt[S_IDLE] = 1'b1;
      end
    end
    if (fsm_r[S_READ]) begin
      if (active && age_r && last_write) begin
        fsm_nxt[S_DWELL] = 1'b1;
      end else if (read_end) begin
        fsm_nxt[S_IDLE] = 1'b1;
      end else begin
        fsm_nxt[S_READ] = 1'b1;
      end
    end
    if (fsm_r[S_DWELL]) begin
      if (dwell_end) begin
        fsm_nxt[S_IDLE] = 1'b1;
      end else begin
        fsm_nxt[S_DWELL] = 1'b1;
      end
    end
    if (i_clear || i_done) begin
      fsm_nxt = FSM_IDLE;
    end
  end

  // Release the request after the last sample, or at the end of the dwell
  assign o_release = (read_end || dwell_end) && !i_clear && !i_done;

  // Dwell: count the request's high cycles up to the last write, then hold the
  // request that long again plus the dwell
  assign hold_load = active && age_r && last_write;
  assign hold_down = fsm_r[S_DWELL] && (hold_r != '0);
  assign hold_up   = age_r && i_pwr_req && !fsm_r[S_DWELL] && !hold_load;

  always_comb begin
    hold_nxt = hold_r;
    if (wipe) begin
      hold_nxt = '0;
    end else if (hold_load) begin
      hold_nxt = hold_r + HOLD_W'(i_age_dwell);
    end else if (hold_down) begin
      hold_nxt = hold_r - 1'b1;
    end else if (hold_up) begin
      hold_nxt = hold_r + 1'b1;
    end
  end

  // Sample the anti-aging option at the start
  always_comb begin
    age_nxt = age_r;
    if (i_clear) begin
      age_nxt = 1'b0;
    end else if (start) begin
      age_nxt = i_age_enable;
    end
  end

  // Issue the next address while a buffer entry is free for its data. The cycle two
  // after a read belongs to the write-back of that word
  assign write_back = age_r && capture_r && !i_clear;
  assign issue = active && !i_clear && !write_back && (next_addr_r != END_ADDR) && i_room;

  always_comb begin
    cs_nxt = issue || write_back;
    we_nxt = write_back;
    addr_nxt = addr_r;
    next_addr_nxt = next_addr_r;
    sample_addr_nxt = sample_addr_r;
    if (wipe) begin
      addr_nxt = '0;
      next_addr_nxt = '0;
      sample_addr_nxt = '0;
    end else begin
      if (write_back) begin
        addr_nxt = sample_addr_r;
      end else if (issue) begin
        addr_nxt = next_addr_r[PUF_ADDR_W-1:0];
        next_addr_nxt = next_addr_r + 1'b1;
      end
      if (age_r && reading) begin
        sample_addr_nxt = addr_r;
      end
    end
  end

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= '0;
      age_r <= 1'b0;
      cs_r <= 1'b0;
      we_r <= 1'b0;
      addr_r <= '0;
      next_addr_r <= '0;
      sample_addr_r <= '0;
      capture_r <= 1'b0;
    end else begin
      hold_r <= hold_nxt;
      age_r <= age_nxt;
      cs_r <= cs_nxt;
      we_r <= we_nxt;
      addr_r <= addr_nxt;
      next_addr_r <= next_addr_nxt;
      sample_addr_r <= sample_addr_nxt;
      capture_r <= reading && !i_clear;
    end
  end

  // Outputs
  assign o_capture = capture_r;
  assign o_write_back = write_back;
  assign o_in_flight = cs_r || capture_r;
  assign o_puf_cs = cs_r;
  assign o_puf_we = we_r;
  assign o_puf_addr = addr_r;
  assign o_fsm_err = !$onehot(fsm_r);

`ifndef SYNTHESIS
  // Specification bounds on the readout span, H and H plus the dwell
  localparam int unsigned SPAN_LIMIT = 1024;
  localparam int unsigned H_LIMIT = 132100;
  localparam int unsigned H_DWELL_LIMIT = 197635;
  localparam int unsigned SPAN_W = 11;
  localparam int unsigned RUN_W = HOLD_W + 2;

  // Track reads, writes, the request's high run and the powered phase independently
  logic [PUF_ADDR_W:0] reads_seen_r;
  logic [PUF_ADDR_W:0] writes_seen_r;
  logic [SPAN_W-1:0] span_r;
  logic [RUN_W-1:0] high_run_r;
  logic [RUN_W-1:0] h_seen_r;
  logic all_written_r;
  logic powered_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      high_run_r <= '0;
    end else begin
      high_run_r <= i_pwr_req ? high_run_r + 1'b1 : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start || i_clear) begin
      reads_seen_r <= '0;
      writes_seen_r <= '0;
      span_r <= '0;
      h_seen_r <= '0;
      all_written_r <= 1'b0;
      powered_seen_r <= 1'b0;
    end else begin
      if (reading) begin
        reads_seen_r <= reads_seen_r + 1'b1;
      end
      if (o_puf_we) begin
        writes_seen_r <= writes_seen_r + 1'b1;
      end
      if (((reads_seen_r != '0) || reading) && (span_r != '1)) begin
        span_r <= span_r + 1'b1;
      end
      if (last_write) begin
        h_seen_r <= high_run_r + 1'b1;
        all_written_r <= 1'b1;
      end
      if (active) begin
        powered_seen_r <= 1'b1;
      end
    end
  end

  // Start only from idle
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> fsm_r[S_IDLE]);

  a_dwell_powered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fsm_r[S_DWELL] |-> i_pwr_req && i_powered);

  // Without anti-aging the request falls in the cycle after the last word is sampled
  a_release_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_rst_n && !i_clear && !age_r && (active && last_capture) |=> $fell(
      i_pwr_req
  ));

  // With anti-aging the request is high for 2H + dwell cycles, H up to the last write
  a_release_after_dwell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) && $fell(
      i_pwr_req
  ) && all_written_r && !$past(
      i_clear
  ) |-> (high_run_r == (h_seen_r << 1) + RUN_W'(i_age_dwell)));

  // An early fall with anti-aging on is a power-up that never reached the powered phase
  a_no_early_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) && $fell(
      i_pwr_req
  ) && age_r && !$past(
      i_clear
  ) |-> all_written_r || !powered_seen_r);

  // No access without power
  a_cs_powered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_puf_cs |-> (i_pwr_req && active));

  a_capture_powered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (capture_r && !i_clear) |-> i_pwr_req);

  // Reads go out once each and in order
  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_puf_cs |-> (o_puf_addr <= LAST_WORD));

  a_read_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reading |-> ({1'b0, o_puf_addr} == reads_seen_r));

  // Writes only in the readout with anti-aging on
  a_write_in_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_puf_we |-> o_puf_cs && age_r && active);

  // Each word read is written back once, two cycles later.
  // A reset held low for one edge only rises before the assertions run at that edge.
  // Disable iff then misses it while the antecedent samples the state before reset, so
  // the antecedent checks the reset as well.
  a_write_follows_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rst_n && reading && age_r && !i_clear) ##1 (i_rst_n && !i_clear) |=> o_puf_we &&
      (o_puf_addr == $past(
      o_puf_addr, 2
  )));

  a_write_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_puf_we |-> ({1'b0, o_puf_addr} == writes_seen_r));

  a_all_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fsm_r[S_READ] && fsm_nxt[S_DWELL] |-> (writes_seen_r == END_ADDR - 1'b1) &&
      (reads_seen_r == END_ADDR));

  a_no_write_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !age_r |-> !o_puf_we);

  // The readout and the request stay within the bounds that size the counters
  a_span_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      last_write |-> (span_r < SPAN_W'(SPAN_LIMIT - 1)));

  a_h_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      last_write |-> (high_run_r + 1'b1 < RUN_W'(H_LIMIT)) &&
      (high_run_r + 1'b1 + RUN_W'(i_age_dwell) < RUN_W'(H_DWELL_LIMIT)));

  // No counter wraps
  a_hold_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !wipe |-> !(hold_up && (hold_r == '1)) &&
      !(hold_load && ({1'b0, hold_r} + (HOLD_W + 1)'(i_age_dwell) > (HOLD_W + 1)'({HOLD_W{1'b1}}))));
`endif

endmodule
