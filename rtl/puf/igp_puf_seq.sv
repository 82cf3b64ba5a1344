// PUF SRAM sequencer

module igp_puf_seq
  import igp_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  config_t                        i_cfg,
    input  logic                           i_clear,
    input  logic                           i_start,
    input  logic                           i_store,
    output logic                           o_busy,
    output logic                           o_done,
    output unit_status_e                   o_status,
    output logic                           o_word_valid,
    output logic         [ PUF_ADDR_W-1:0] o_word_index,
    output logic         [ PUF_WORD_W-1:0] o_word_a,
    output logic         [ PUF_WORD_W-1:0] o_word_b,
    input  logic                           i_word_ready,
    output logic                           o_mask_next,
    input  logic         [ PUF_WORD_W-1:0] i_mask,
    output logic                           o_ram_req,
    output logic                           o_ram_we,
    output logic         [WRAM_ADDR_W-1:0] o_ram_addr,
    output logic         [WRAM_DATA_W-1:0] o_ram_wdata,
    output logic         [WRAM_DATA_W-1:0] o_ram_wmask,
    input  logic                           i_ram_gnt,
    output logic                           o_puf_cs,
    output logic                           o_puf_we,
    output logic         [ PUF_ADDR_W-1:0] o_puf_addr,
    output logic         [ PUF_WORD_W-1:0] o_puf_wdata,
    input  logic         [ PUF_WORD_W-1:0] i_puf_rdata,
    output logic                           o_puf_pwr_req,
    input  logic                           i_puf_pwr_ack,
    output logic                           o_recov_power,
    output logic                           o_recov_health,
    output logic                           o_fsm_err
);

  typedef enum int unsigned {
    P_IDLE      = 0,
    P_WAIT_LOW  = 1,
    P_WAIT_ACK  = 2,
    P_SETTLE    = 3,
    P_READ      = 4,
    P_WAIT_FALL = 5,
    P_OFF       = 6,
    P_DRAIN     = 7,
    P_DONE      = 8
  } puf_state_e;
  localparam int unsigned NUM_P = 9;
  localparam logic [NUM_P-1:0] FSM_IDLE = NUM_P'(1) << P_IDLE;

  // Share buffer entries. Words in flight reserve an entry before they are read
  localparam int unsigned DEPTH = 2;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);
  localparam int unsigned OCC_W = $clog2(DEPTH + 4);

  localparam int unsigned TIMER_W = 16;
  localparam int unsigned HW_W = 13;
  localparam int unsigned STUCK_W = 8;
  localparam int unsigned POP_W = $clog2(PUF_WORD_W + 1);
  localparam logic [TIMER_W-1:0] SYNC_WAIT = TIMER_W'(2);
  localparam logic [PUF_ADDR_W-1:0] LAST_WORD = PUF_ADDR_W'(PUF_WORDS - 1);
  localparam logic [PUF_ADDR_W:0] END_ADDR = (PUF_ADDR_W + 1)'(PUF_WORDS);
  localparam logic [WRAM_ADDR_W-1:0] ROW_A0 = WRAM_ADDR_W'(SHARE_A_ROW0);
  localparam logic [WRAM_ADDR_W-1:0] ROW_B0 = WRAM_ADDR_W'(SHARE_B_ROW0);
  localparam logic [WRAM_DATA_W-1:0] LOW_HALF = {{PUF_WORD_W{1'b0}}, {PUF_WORD_W{1'b1}}};

  logic [NUM_P-1:0] fsm_r;
  logic [NUM_P-1:0] fsm_nxt;

  logic ack_sync;
  logic [TIMER_W-1:0] timer_r;
  logic [TIMER_W-1:0] timer_nxt;
  logic store_r;
  logic store_nxt;
  logic pwr_req_r;
  logic pwr_req_nxt;
  logic power_fail_r;
  logic power_fail_nxt;

  logic cs_r;
  logic cs_nxt;
  logic [PUF_ADDR_W-1:0] addr_r;
  logic [PUF_ADDR_W-1:0] addr_nxt;
  logic [PUF_ADDR_W:0] next_addr_r;
  logic [PUF_ADDR_W:0] next_addr_nxt;
  logic capture_r;
  logic raw_valid_r;
  logic [PUF_WORD_W-1:0] raw_r;
  logic [PUF_WORD_W-1:0] raw_nxt;

  logic [DEPTH-1:0][PUF_WORD_W-1:0] slot_a_r;
  logic [DEPTH-1:0][PUF_WORD_W-1:0] slot_a_nxt;
  logic [DEPTH-1:0][PUF_WORD_W-1:0] slot_b_r;
  logic [DEPTH-1:0][PUF_WORD_W-1:0] slot_b_nxt;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [PTR_W-1:0] last_ptr;
  logic [FILL_W-1:0] count_r;
  logic [FILL_W-1:0] count_nxt;
  logic [PUF_ADDR_W-1:0] out_index_r;
  logic [PUF_ADDR_W-1:0] out_index_nxt;
  logic phase_b_r;
  logic phase_b_nxt;

  logic pushed_r;
  logic pushed_nxt;
  logic [HW_W-1:0] ones_r;
  logic [HW_W-1:0] ones_nxt;
  logic [STUCK_W-1:0] stuck_r;
  logic [STUCK_W-1:0] stuck_nxt;

  logic start;
  logic wipe;
  logic last_capture;
  logic push;
  logic pop;
  logic issue;
  logic pipe_empty;
  logic [OCC_W-1:0] occupancy;
  logic [OCC_W-1:0] credit;
  logic word_stuck;
  logic [POP_W-1:0] word_ones;
  logic health_fail;
  logic waiting;
  logic timed_out;
  logic settle_over;
  logic off_over;
  logic [PUF_WORD_W-1:0] head_a;
  logic [PUF_WORD_W-1:0] head_b;

  // Control state flops
  igp_flop #(
      .WIDTH      (NUM_P),
      .RESET_VALUE(FSM_IDLE)
  ) u_fsm (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (fsm_nxt),
      .o_q    (fsm_r)
  );

  // Synchronize the power acknowledge before anything looks at it
  igp_sync u_ack_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_puf_pwr_ack),
      .o_q    (ack_sync)
  );

  // Only the power and health fields are used here
  logic unused_cfg;
  assign unused_cfg = ^{i_cfg.nvm_base, i_cfg.bus_retry, i_cfg.age_enable, i_cfg.age_dwell};

  // Decode events
  assign start = fsm_r[P_IDLE] && i_start;
  assign wipe = i_clear || start || fsm_r[P_DONE];
  assign timed_out = (timer_r == i_cfg.pwr_timeout);
  assign settle_over = ({1'b0, timer_r} + 1'b1) >= {1'b0, i_cfg.pwr_settle};
  assign off_over = ({1'b0, timer_r} + 1'b1) >= {1'b0, i_cfg.pwr_off};
  assign last_capture = capture_r && !cs_r && (next_addr_r == END_ADDR);
  assign push = raw_valid_r;
  assign pipe_empty = !cs_r && !capture_r && !raw_valid_r && (count_r == '0);

  // Step through power-up, readout and power-down
  always_comb begin
    fsm_nxt = '0;
    if (fsm_r[P_IDLE]) begin
      if (i_start) begin
        fsm_nxt[P_WAIT_LOW] = 1'b1;
      end else begin
        fsm_nxt[P_IDLE] = 1'b1;
      end
    end
    if (fsm_r[P_WAIT_LOW]) begin
      if (!ack_sync && (timer_r >= SYNC_WAIT)) begin
        fsm_nxt[P_WAIT_ACK] = 1'b1;
      end else if (timed_out) begin
        fsm_nxt[P_DONE] = 1'b1;
      end else begin
        fsm_nxt[P_WAIT_LOW] = 1'b1;
      end
    end
    if (fsm_r[P_WAIT_ACK]) begin
      if (ack_sync) begin
        fsm_nxt[P_SETTLE] = 1'b1;
      end else if (timed_out) begin
        fsm_nxt[P_DONE] = 1'b1;
      end else begin
        fsm_nxt[P_WAIT_ACK] = 1'b1;
      end
    end
    if (fsm_r[P_SETTLE]) begin
      if (settle_over) begin
        fsm_nxt[P_READ] = 1'b1;
      end else begin
        fsm_nxt[P_SETTLE] = 1'b1;
      end
    end
    if (fsm_r[P_READ]) begin
      if (last_capture) begin
        fsm_nxt[P_WAIT_FALL] = 1'b1;
      end else begin
        fsm_nxt[P_READ] = 1'b1;
      end
    end
    if (fsm_r[P_WAIT_FALL]) begin
      if (!ack_sync) begin
        fsm_nxt[P_OFF] = 1'b1;
      end else if (timed_out) begin
        fsm_nxt[P_DRAIN] = 1'b1;
      end else begin
        fsm_nxt[P_WAIT_FALL] = 1'b1;
      end
    end
    if (fsm_r[P_OFF]) begin
      if (off_over) begin
        fsm_nxt[P_DRAIN] = 1'b1;
      end else begin
        fsm_nxt[P_OFF] = 1'b1;
      end
    end
    if (fsm_r[P_DRAIN]) begin
      if (pipe_empty) begin
        fsm_nxt[P_DONE] = 1'b1;
      end else begin
        fsm_nxt[P_DRAIN] = 1'b1;
      end
    end
    if (fsm_r[P_DONE]) begin
      fsm_nxt[P_IDLE] = 1'b1;
    end
    if (i_clear) begin
      fsm_nxt = FSM_IDLE;
    end
  end

  // Count cycles in each waiting state
  assign waiting = fsm_r[P_WAIT_LOW] || fsm_r[P_WAIT_ACK] || fsm_r[P_SETTLE] ||
      fsm_r[P_WAIT_FALL] || fsm_r[P_OFF];

  always_comb begin
    timer_nxt = '0;
    if (waiting && (fsm_nxt == fsm_r)) begin
      timer_nxt = timer_r + 1'b1;
    end
  end

  // Power request and failure flag
  always_comb begin
    pwr_req_nxt = pwr_req_r;
    power_fail_nxt = power_fail_r;
    store_nxt = store_r;
    if (i_clear) begin
      pwr_req_nxt = 1'b0;
      power_fail_nxt = 1'b0;
      store_nxt = 1'b0;
    end else if (start) begin
      power_fail_nxt = 1'b0;
      store_nxt = i_store;
    end else begin
      if (fsm_r[P_WAIT_LOW] && fsm_nxt[P_WAIT_ACK]) begin
        pwr_req_nxt = 1'b1;
      end
      if ((fsm_r[P_WAIT_LOW] || fsm_r[P_WAIT_ACK]) && fsm_nxt[P_DONE]) begin
        pwr_req_nxt = 1'b0;
        power_fail_nxt = 1'b1;
      end
      if (fsm_r[P_READ] && last_capture) begin
        pwr_req_nxt = 1'b0;
      end
      if (fsm_r[P_WAIT_FALL] && fsm_nxt[P_DRAIN]) begin
        power_fail_nxt = 1'b1;
      end
    end
  end

  // Issue the next address while a buffer entry is free for its data
  assign occupancy = OCC_W'(cs_r) + OCC_W'(capture_r) + OCC_W'(raw_valid_r) + OCC_W'(count_r);
  assign credit = OCC_W'(DEPTH) + OCC_W'(pop);
  assign issue = fsm_r[P_READ] && !i_clear && (next_addr_r != END_ADDR) && (occupancy < credit);

  always_comb begin
    cs_nxt = issue;
    addr_nxt = addr_r;
    next_addr_nxt = next_addr_r;
    if (wipe) begin
      addr_nxt = '0;
      next_addr_nxt = '0;
    end else if (issue) begin
      addr_nxt = next_addr_r[PUF_ADDR_W-1:0];
      next_addr_nxt = next_addr_r + 1'b1;
    end
  end

  // Capture register, the only place the raw word is held
  assign raw_nxt = (capture_r && !i_clear) ? i_puf_rdata : '0;

  // Health tests on the raw word. Equality with the previous word is taken
  // against its two shares, so the previous raw word is never rebuilt.
  assign last_ptr = wr_ptr_r - 1'b1;
  assign word_ones = POP_W'(unsigned'($countones(raw_r)));
  assign word_stuck = (raw_r == '0) || (raw_r == '1) ||
      (pushed_r && (((raw_r ^ slot_a_r[last_ptr]) ^ slot_b_r[last_ptr]) == '0));

  always_comb begin
    ones_nxt   = ones_r;
    stuck_nxt  = stuck_r;
    pushed_nxt = pushed_r;
    if (wipe) begin
      ones_nxt   = '0;
      stuck_nxt  = '0;
      pushed_nxt = 1'b0;
    end else if (push) begin
      ones_nxt   = ones_r + HW_W'(word_ones);
      stuck_nxt  = stuck_r + STUCK_W'(word_stuck);
      pushed_nxt = 1'b1;
    end
  end

  assign health_fail = (ones_r < i_cfg.health_hw_min) || (ones_r > i_cfg.health_hw_max) ||
      (stuck_r > i_cfg.health_stuck);

  // Split into shares and queue
  assign head_a = slot_a_r[rd_ptr_r];
  assign head_b = slot_b_r[rd_ptr_r];

  always_comb begin
    pop = 1'b0;
    if (count_r != '0) begin
      if (store_r) begin
        pop = i_ram_gnt && phase_b_r;
      end else begin
        pop = i_word_ready;
      end
    end
  end

  always_comb begin
    slot_a_nxt = slot_a_r;
    slot_b_nxt = slot_b_r;
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    count_nxt = count_r;
    out_index_nxt = out_index_r;
    phase_b_nxt = phase_b_r;
    if (wipe) begin
      slot_a_nxt = '0;
      slot_b_nxt = '0;
      wr_ptr_nxt = '0;
      rd_ptr_nxt = '0;
      count_nxt = '0;
      out_index_nxt = '0;
      phase_b_nxt = 1'b0;
    end else begin
      if (push) begin
        slot_a_nxt[wr_ptr_r] = raw_r ^ i_mask;
        slot_b_nxt[wr_ptr_r] = i_mask;
        wr_ptr_nxt = wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_nxt = rd_ptr_r + 1'b1;
        out_index_nxt = out_index_r + 1'b1;
      end
      if (store_r && o_ram_req && i_ram_gnt) begin
        phase_b_nxt = !phase_b_r;
      end
      count_nxt = count_r + FILL_W'(push) - FILL_W'(pop);
    end
  end

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timer_r <= '0;
      store_r <= 1'b0;
      pwr_req_r <= 1'b0;
      power_fail_r <= 1'b0;
      cs_r <= 1'b0;
      addr_r <= '0;
      next_addr_r <= '0;
      capture_r <= 1'b0;
      raw_valid_r <= 1'b0;
      raw_r <= '0;
      slot_a_r <= '0;
      slot_b_r <= '0;
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r <= '0;
      out_index_r <= '0;
      phase_b_r <= 1'b0;
      pushed_r <= 1'b0;
      ones_r <= '0;
      stuck_r <= '0;
    end else begin
      timer_r <= timer_nxt;
      store_r <= store_nxt;
      pwr_req_r <= pwr_req_nxt;
      power_fail_r <= power_fail_nxt;
      cs_r <= cs_nxt;
      addr_r <= addr_nxt;
      next_addr_r <= next_addr_nxt;
      capture_r <= cs_r && !i_clear;
      raw_valid_r <= capture_r && !i_clear;
      raw_r <= raw_nxt;
      slot_a_r <= slot_a_nxt;
      slot_b_r <= slot_b_nxt;
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r <= count_nxt;
      out_index_r <= out_index_nxt;
      phase_b_r <= phase_b_nxt;
      pushed_r <= pushed_nxt;
      ones_r <= ones_nxt;
      stuck_r <= stuck_nxt;
    end
  end

  // Share stream in enroll mode
  assign o_word_valid = !store_r && (count_r != '0);
  assign o_word_index = out_index_r;
  assign o_word_a = o_word_valid ? head_a : '0;
  assign o_word_b = o_word_valid ? head_b : '0;
  assign o_mask_next = push;

  // Share rows in reconstruct mode, share A first
  assign o_ram_req = store_r && (count_r != '0);
  assign o_ram_we = 1'b1;
  assign o_ram_addr = (phase_b_r ? ROW_B0 : ROW_A0) + WRAM_ADDR_W'(out_index_r[PUF_ADDR_W-1:1]);
  assign o_ram_wdata = o_ram_req ? {2{phase_b_r ? head_b : head_a}} : '0;
  assign o_ram_wmask = out_index_r[0] ? ~LOW_HALF : LOW_HALF;

  // PUF SRAM port
  assign o_puf_cs = cs_r;
  assign o_puf_addr = addr_r;
  assign o_puf_we = 1'b0;
  assign o_puf_wdata = '0;
  assign o_puf_pwr_req = pwr_req_r;

  // Result
  assign o_busy = !fsm_r[P_IDLE];
  assign o_done = fsm_r[P_DONE];
  assign o_recov_power = fsm_r[P_DONE] && power_fail_r;
  assign o_recov_health = fsm_r[P_DONE] && !power_fail_r && health_fail;
  assign o_fsm_err = !$onehot(fsm_r);

  always_comb begin
    o_status = UNIT_OK;
    if (power_fail_r) begin
      o_status = UNIT_POWER;
    end else if (health_fail) begin
      o_status = UNIT_HEALTH;
    end
  end

`ifndef SYNTHESIS
  // A clear leaves no response word or share behind
  a_clear_zeroes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear |=> (raw_r == '0) && (slot_a_r == '0) && (slot_b_r == '0));

  // The request rises only after the acknowledge was low, and the readout
  // starts only after the acknowledge rose
  a_req_after_ack_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_puf_pwr_req
  ) |-> $past(
      !ack_sync
  ));

  a_settle_after_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fsm_r[P_SETTLE] |-> o_puf_pwr_req);

  a_off_after_fall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fsm_r[P_OFF] |-> !o_puf_pwr_req);

  // The request falls in the cycle after the last word is sampled
  a_release_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) !i_clear && (fsm_r[P_READ] && last_capture) |=> $fell(
      o_puf_pwr_req
  ));

  // No read without power, and no read data taken after the power drops
  a_cs_powered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_puf_cs |-> (o_puf_pwr_req && fsm_r[P_READ]));

  a_capture_powered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (capture_r && !i_clear) |-> o_puf_pwr_req);

  a_no_read_after_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(o_puf_pwr_req) |-> !o_puf_cs);

  // Addresses go out in order
  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_puf_cs |-> (o_puf_addr <= LAST_WORD));

  // The raw word lives one cycle, and always finds a free entry
  a_raw_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !raw_valid_r |-> (raw_r == '0));

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> ((count_r < FILL_W'(DEPTH)) || pop));

  // Store writes reach only the share rows
  a_store_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ram_req |-> (o_ram_we && (o_ram_addr >= ROW_A0) &&
      (o_ram_addr < ROW_B0 + WRAM_ADDR_W'(SHARE_ROWS))));

  // The write request holds until granted
  a_ram_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) !i_clear && (o_ram_req && !i_ram_gnt) |=> o_ram_req &&
      $stable(
      o_ram_addr
  ) && $stable(
      o_ram_wdata
  ) && $stable(
      o_ram_wmask
  ));

  // The stream holds while stalled
  a_stream_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) !i_clear && (o_word_valid && !i_word_ready) |=>
      o_word_valid && $stable(
      o_word_index
  ) && $stable(
      o_word_a
  ) && $stable(
      o_word_b
  ));

  // Done is a single pulse
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);
`endif

endmodule
