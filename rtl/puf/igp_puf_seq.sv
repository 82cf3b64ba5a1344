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
    output logic                           o_clk_req,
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
    P_DONE      = 8,
    P_DWELL     = 9
  } puf_state_e;
  localparam int unsigned NUM_P = 10;
  localparam logic [NUM_P-1:0] FSM_IDLE = NUM_P'(1) << P_IDLE;

  // Share buffer entries. Words in flight reserve an entry before they are read
  localparam int unsigned DEPTH = 2;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);
  localparam int unsigned OCC_W = $clog2(DEPTH + 4);

  localparam int unsigned TIMER_W = 16;
  localparam int unsigned FLUSH_W = 2;
  localparam int unsigned HOLD_W = 18;
  localparam int unsigned HW_W = 13;
  localparam int unsigned STUCK_W = 8;
  localparam int unsigned POP_W = $clog2(PUF_WORD_W + 1);
  localparam logic [FLUSH_W-1:0] SYNC_WAIT = FLUSH_W'(2);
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
  logic [FLUSH_W-1:0] flush_r;
  logic [FLUSH_W-1:0] flush_nxt;
  logic [TIMER_W-1:0] off_r;
  logic [TIMER_W-1:0] off_nxt;
  logic [HOLD_W-1:0] hold_r;
  logic [HOLD_W-1:0] hold_nxt;
  logic store_r;
  logic store_nxt;
  logic age_r;
  logic age_nxt;
  logic pwr_req_r;
  logic pwr_req_nxt;
  logic power_fail_r;
  logic power_fail_nxt;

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
  logic raw_valid_r;
  logic [PUF_WORD_W-1:0] raw_r;
  logic [PUF_WORD_W-1:0] raw_nxt;
  logic [PUF_WORD_W-1:0] wdata_r;
  logic [PUF_WORD_W-1:0] wdata_nxt;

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
  logic reading;
  logic last_capture;
  logic last_write;
  logic write_back;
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
  logic ack_waiting;
  logic timer_keep;
  logic timer_step;
  logic timed_out;
  logic settle_over;
  logic flushed;
  logic off_done;
  logic off_step;
  logic hold_up;
  logic hold_load;
  logic hold_down;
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

  // Only the power, health and anti-aging fields are used here
  logic unused_cfg;
  assign unused_cfg = ^{i_cfg.nvm_base, i_cfg.bus_retry};

  // Decode events
  assign start = fsm_r[P_IDLE] && i_start;
  assign wipe = i_clear || start || fsm_r[P_DONE];
  assign timed_out = (timer_r == i_cfg.pwr_timeout);
  assign settle_over = ({1'b0, timer_r} + 1'b1) >= {1'b0, i_cfg.pwr_settle};
  assign flushed = (flush_r == SYNC_WAIT);
  assign off_done = (off_r >= i_cfg.pwr_off);
  assign reading = cs_r && !we_r;
  assign last_capture = capture_r && !reading && (next_addr_r == END_ADDR);
  assign last_write = we_r && (addr_r == LAST_WORD);
  assign push = raw_valid_r;
  assign pipe_empty = !cs_r && !capture_r && !raw_valid_r && (count_r == '0);

  // Step through power-up, readout, dwell and power-down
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
      if (!ack_sync && flushed && off_done) begin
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
      if (age_r && last_write) begin
        fsm_nxt[P_DWELL] = 1'b1;
      end else if (!age_r && last_capture) begin
        fsm_nxt[P_WAIT_FALL] = 1'b1;
      end else begin
        fsm_nxt[P_READ] = 1'b1;
      end
    end
    if (fsm_r[P_DWELL]) begin
      if (hold_r == '0) begin
        fsm_nxt[P_WAIT_FALL] = 1'b1;
      end else begin
        fsm_nxt[P_DWELL] = 1'b1;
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
    // An acknowledge that rises again on its own fails like the wait before a power-up
    if (fsm_r[P_OFF]) begin
      if (off_done || timed_out) begin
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

  // Count cycles in each waiting state. Before the power-up and after the fall only
  // the cycles with the acknowledge high count, so a long off-time never times out.
  assign waiting = fsm_r[P_WAIT_ACK] || fsm_r[P_SETTLE] || fsm_r[P_WAIT_FALL];
  assign ack_waiting = fsm_r[P_WAIT_LOW] || fsm_r[P_OFF];
  assign timer_keep = (waiting || ack_waiting) && (fsm_nxt == fsm_r);
  assign timer_step = waiting || ack_sync;

  always_comb begin
    timer_nxt = '0;
    if (timer_keep) begin
      timer_nxt = timer_r + TIMER_W'(timer_step);
    end
  end

  // Give the acknowledge synchronizer time to flush before the request may rise
  always_comb begin
    flush_nxt = '0;
    if (fsm_r[P_WAIT_LOW] && fsm_nxt[P_WAIT_LOW]) begin
      flush_nxt = flushed ? flush_r : flush_r + 1'b1;
    end
  end

  // Off-time: consecutive cycles with the acknowledge and the request low. No clear
  // restarts it, because a zeroize may drop the request at any point of a readout.
  assign off_step = !ack_sync && !pwr_req_r && !off_done;

  always_comb begin
    off_nxt = off_r;
    if (ack_sync || pwr_req_r) begin
      off_nxt = '0;
    end else if (off_step) begin
      off_nxt = off_r + 1'b1;
    end
  end

  // Dwell: count the request's high cycles up to the last write, then hold the
  // request that long again plus the dwell
  assign hold_load = fsm_r[P_READ] && age_r && last_write;
  assign hold_down = fsm_r[P_DWELL] && (hold_r != '0);
  assign hold_up   = age_r && pwr_req_r && !fsm_r[P_DWELL] && !hold_load;

  always_comb begin
    hold_nxt = hold_r;
    if (wipe) begin
      hold_nxt = '0;
    end else if (hold_load) begin
      hold_nxt = hold_r + HOLD_W'(i_cfg.age_dwell);
    end else if (hold_down) begin
      hold_nxt = hold_r - 1'b1;
    end else if (hold_up) begin
      hold_nxt = hold_r + 1'b1;
    end
  end

  // Power request, failure flag and the options sampled at the start
  always_comb begin
    pwr_req_nxt = pwr_req_r;
    power_fail_nxt = power_fail_r;
    store_nxt = store_r;
    age_nxt = age_r;
    if (i_clear) begin
      pwr_req_nxt = 1'b0;
      power_fail_nxt = 1'b0;
      store_nxt = 1'b0;
      age_nxt = 1'b0;
    end else if (start) begin
      power_fail_nxt = 1'b0;
      store_nxt = i_store;
      age_nxt = i_cfg.age_enable;
    end else begin
      if (fsm_r[P_WAIT_LOW] && fsm_nxt[P_WAIT_ACK]) begin
        pwr_req_nxt = 1'b1;
      end
      if ((fsm_r[P_WAIT_LOW] || fsm_r[P_WAIT_ACK]) && fsm_nxt[P_DONE]) begin
        pwr_req_nxt = 1'b0;
        power_fail_nxt = 1'b1;
      end
      if ((fsm_r[P_READ] || fsm_r[P_DWELL]) && fsm_nxt[P_WAIT_FALL]) begin
        pwr_req_nxt = 1'b0;
      end
      if (fsm_r[P_WAIT_FALL] && fsm_nxt[P_DRAIN]) begin
        power_fail_nxt = 1'b1;
      end
      if (fsm_r[P_OFF] && fsm_nxt[P_DRAIN] && !off_done) begin
        power_fail_nxt = 1'b1;
      end
    end
  end

  // Issue the next address while a buffer entry is free for its data. The cycle two
  // after a read belongs to the write-back of that word
  assign occupancy = OCC_W'(reading) + OCC_W'(capture_r) + OCC_W'(raw_valid_r) + OCC_W'(count_r);
  assign credit = OCC_W'(DEPTH) + OCC_W'(pop);
  assign write_back = age_r && capture_r && !i_clear;
  assign issue = fsm_r[P_READ] && !i_clear && !write_back && (next_addr_r != END_ADDR) &&
      (occupancy < credit);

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

  // Capture and write-back registers, the only places the raw word is held
  assign raw_nxt = (capture_r && !i_clear) ? i_puf_rdata : '0;
  assign wdata_nxt = write_back ? ~i_puf_rdata : '0;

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
      flush_r <= '0;
      off_r <= '0;
      hold_r <= '0;
      store_r <= 1'b0;
      age_r <= 1'b0;
      pwr_req_r <= 1'b0;
      power_fail_r <= 1'b0;
      cs_r <= 1'b0;
      we_r <= 1'b0;
      addr_r <= '0;
      next_addr_r <= '0;
      sample_addr_r <= '0;
      capture_r <= 1'b0;
      raw_valid_r <= 1'b0;
      raw_r <= '0;
      wdata_r <= '0;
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
      flush_r <= flush_nxt;
      off_r <= off_nxt;
      hold_r <= hold_nxt;
      store_r <= store_nxt;
      age_r <= age_nxt;
      pwr_req_r <= pwr_req_nxt;
      power_fail_r <= power_fail_nxt;
      cs_r <= cs_nxt;
      we_r <= we_nxt;
      addr_r <= addr_nxt;
      next_addr_r <= next_addr_nxt;
      sample_addr_r <= sample_addr_nxt;
      capture_r <= reading && !i_clear;
      raw_valid_r <= capture_r && !i_clear;
      raw_r <= raw_nxt;
      wdata_r <= wdata_nxt;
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
  assign o_puf_we = we_r;
  assign o_puf_addr = addr_r;
  assign o_puf_wdata = wdata_r;
  assign o_puf_pwr_req = pwr_req_r;

  // Keep the clock running until the off-time is over, idle or not
  assign o_clk_req = ack_sync || !off_done;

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
  // Specification bounds on the readout span, H and H plus the dwell
  localparam int unsigned SPAN_LIMIT = 1024;
  localparam int unsigned H_LIMIT = 132100;
  localparam int unsigned H_DWELL_LIMIT = 197635;
  localparam int unsigned SPAN_W = 11;
  localparam int unsigned RUN_W = HOLD_W + 2;

  // Track reads, writes, the request's high run and the off run independently
  logic [PUF_ADDR_W:0] reads_seen_r;
  logic [PUF_ADDR_W:0] writes_seen_r;
  logic [SPAN_W-1:0] span_r;
  logic [RUN_W-1:0] high_run_r;
  logic [RUN_W-1:0] h_seen_r;
  logic all_written_r;
  logic [TIMER_W:0] low_run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      high_run_r <= '0;
      low_run_r  <= '0;
    end else begin
      high_run_r <= o_puf_pwr_req ? high_run_r + 1'b1 : '0;
      if (ack_sync || o_puf_pwr_req) begin
        low_run_r <= '0;
      end else if (low_run_r != '1) begin
        low_run_r <= low_run_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start || i_clear) begin
      reads_seen_r <= '0;
      writes_seen_r <= '0;
      span_r <= '0;
      h_seen_r <= '0;
      all_written_r <= 1'b0;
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
    end
  end

  // A clear leaves no response word or share behind
  a_clear_zeroes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear |=> (raw_r == '0) && (wdata_r == '0) && (slot_a_r == '0) && (slot_b_r == '0));

  // A clear drops the request and ends every access at once, and so does reset
  a_clear_stops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear |=> !o_puf_pwr_req && !o_puf_cs && !o_puf_we);

  a_reset_stops :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_puf_pwr_req && !o_puf_cs && !o_puf_we &&
      (o_puf_wdata == '0));

  // The request rises only after the acknowledge was low, and the readout
  // starts only after the acknowledge rose
  a_req_after_ack_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_puf_pwr_req
  ) |-> $past(
      !ack_sync
  ));

  // The request rises only after the off-time, whatever made it fall
  a_rise_after_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_puf_pwr_req
  ) |-> (low_run_r >= (TIMER_W + 1)'(i_cfg.pwr_off)));

  a_settle_after_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fsm_r[P_SETTLE] |-> o_puf_pwr_req);

  a_dwell_powered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fsm_r[P_DWELL] |-> o_puf_pwr_req);

  a_off_after_fall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fsm_r[P_OFF] |-> !o_puf_pwr_req);

  // Without anti-aging the request falls in the cycle after the last word is sampled
  a_release_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      !i_clear && !age_r && (fsm_r[P_READ] && last_capture) |=> $fell(
      o_puf_pwr_req
  ));

  // With anti-aging the request is high for 2H + dwell cycles, H up to the last write
  a_release_after_dwell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
      o_puf_pwr_req
  ) && all_written_r && !$past(
      i_clear
  ) |-> (high_run_r == (h_seen_r << 1) + RUN_W'(i_cfg.age_dwell)));

  a_no_early_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
      o_puf_pwr_req
  ) && age_r && !$past(
      i_clear
  ) |-> all_written_r || power_fail_r);

  // No access without power, and no read data taken after the power drops
  a_cs_powered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_puf_cs |-> (o_puf_pwr_req && fsm_r[P_READ]));

  a_capture_powered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (capture_r && !i_clear) |-> o_puf_pwr_req);

  a_no_read_after_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(o_puf_pwr_req) |-> !o_puf_cs);

  // Reads go out once each and in order
  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_puf_cs |-> (o_puf_addr <= LAST_WORD));

  a_read_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reading |-> ({1'b0, o_puf_addr} == reads_seen_r));

  // Writes only in the readout with anti-aging on, and data only with a write
  a_write_in_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_puf_we |-> o_puf_cs && age_r && fsm_r[P_READ]);

  a_wdata_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_puf_we |-> (o_puf_wdata == '0));

  // Each word read is written back once, two cycles later, with its complement
  a_write_follows_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (reading && age_r && !i_clear) ##1 !i_clear |=> o_puf_we &&
      (o_puf_addr == $past(
      o_puf_addr, 2
  )));

  a_write_complement :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_puf_we |-> $past(
      reading, 2
  ) && (o_puf_addr == $past(
      o_puf_addr, 2
  )) && (o_puf_wdata == ~$past(
      i_puf_rdata
  )));

  a_write_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_puf_we |-> ({1'b0, o_puf_addr} == writes_seen_r));

  a_all_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fsm_r[P_READ] && fsm_nxt[P_DWELL] |-> (writes_seen_r == END_ADDR - 1'b1) &&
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
      (high_run_r + 1'b1 + RUN_W'(i_cfg.age_dwell) < RUN_W'(H_DWELL_LIMIT)));

  // No counter wraps
  a_hold_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !wipe |-> !(hold_up && (hold_r == '1)) &&
      !(hold_load && ({1'b0, hold_r} + (HOLD_W + 1)'(i_cfg.age_dwell) > (HOLD_W + 1)'({HOLD_W{1'b1}}))));

  a_timer_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (timer_keep && timer_step) |-> (timer_r != '1));

  a_off_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) off_step |-> (off_r != '1));

  // The raw word and the write data live one cycle, and the raw word always finds a
  // free entry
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
