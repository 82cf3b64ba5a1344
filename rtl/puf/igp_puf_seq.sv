// PUF sequencer

module igp_puf_seq
  import igp_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_sync_clk,
    input  logic                            i_rst_n,
    input  config_t                         i_cfg,
    input  logic                            i_clear,
    input  logic                            i_start,
    input  logic                            i_store,
    output logic                            o_busy,
    output logic                            o_clk_req,
    output logic                            o_done,
    output unit_status_e                    o_status,
    output logic                            o_word_valid,
    output logic         [  PUF_ADDR_W-1:0] o_word_index,
    output logic         [  PUF_WORD_W-1:0] o_word_a,
    output logic         [  PUF_WORD_W-1:0] o_word_b,
    output logic         [2*PUF_WORD_W-1:0] o_word_cls,
    input  logic                            i_word_ready,
    output logic                            o_mask_next,
    input  logic         [  PUF_WORD_W-1:0] i_mask,
    output logic                            o_ram_req,
    output logic                            o_ram_we,
    output logic         [ WRAM_ADDR_W-1:0] o_ram_addr,
    output logic         [ WRAM_DATA_W-1:0] o_ram_wdata,
    output logic         [ WRAM_DATA_W-1:0] o_ram_wmask,
    input  logic                            i_ram_gnt,
    output logic                            o_ent_req,
    input  logic                            i_ent_ack,
    input  logic         [            31:0] i_ent_data,
    output logic                            o_puf_cs,
    output logic                            o_puf_we,
    output logic         [  PUF_ADDR_W-1:0] o_puf_addr,
    output logic         [  PUF_WORD_W-1:0] o_puf_wdata,
    input  logic         [  PUF_WORD_W-1:0] i_puf_rdata,
    output logic                            o_puf_pwr_req,
    input  logic                            i_puf_pwr_ack,
    output logic                            o_ro_pwr_req,
    input  logic                            i_ro_pwr_ack,
    output logic         [  RO_GROUP_W-1:0] o_ro_group,
    output logic                            o_ro_run,
    output logic                            o_ro_cs,
    output logic         [   RO_PAIR_W-1:0] o_ro_pair,
    input  logic         [   RO_DATA_W-1:0] i_ro_rdata,
    output logic                            o_recov_power,
    output logic                            o_recov_health,
    output logic                            o_fsm_err
);

  typedef enum int unsigned {
    C_IDLE  = 0,
    C_POWER = 1,
    C_DRAIN = 2,
    C_DONE  = 3
  } seq_state_e;
  localparam int unsigned NUM_C = 4;
  localparam logic [NUM_C-1:0] FSM_IDLE = NUM_C'(1) << C_IDLE;

  // Share buffer entries. Words in flight reserve an entry before they are read
  localparam int unsigned DEPTH = 2;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);
  localparam int unsigned OCC_W = $clog2(DEPTH + 4);

  localparam int unsigned CLS_W = 2 * PUF_WORD_W;
  localparam int unsigned HW_W = 13;
  localparam int unsigned STUCK_W = 8;
  localparam int unsigned POP_W = $clog2(PUF_WORD_W + 1);
  localparam int unsigned TIMER_W = $bits(i_cfg.pwr_timeout);
  localparam int unsigned DWELL_W = $bits(i_cfg.age_dwell);
  localparam logic [WRAM_ADDR_W-1:0] ROW_A0 = WRAM_ADDR_W'(SHARE_A_ROW0);
  localparam logic [WRAM_ADDR_W-1:0] ROW_B0 = WRAM_ADDR_W'(SHARE_B_ROW0);
  localparam logic [WRAM_DATA_W-1:0] LOW_HALF = {{PUF_WORD_W{1'b0}}, {PUF_WORD_W{1'b1}}};

  logic [NUM_C-1:0] fsm_r;
  logic [NUM_C-1:0] fsm_nxt;

  logic store_r;
  logic store_nxt;
  logic ro_r;
  logic ro_nxt;
  logic raw_valid_r;
  logic raw_valid_nxt;
  logic [PUF_WORD_W-1:0] raw_r;
  logic [PUF_WORD_W-1:0] raw_nxt;
  logic [CLS_W-1:0] raw_cls_r;
  logic [CLS_W-1:0] raw_cls_nxt;
  logic [PUF_WORD_W-1:0] wdata_r;
  logic [PUF_WORD_W-1:0] wdata_nxt;

  logic [DEPTH-1:0][PUF_WORD_W-1:0] slot_a_r;
  logic [DEPTH-1:0][PUF_WORD_W-1:0] slot_a_nxt;
  logic [DEPTH-1:0][PUF_WORD_W-1:0] slot_b_r;
  logic [DEPTH-1:0][PUF_WORD_W-1:0] slot_b_nxt;
  logic [DEPTH-1:0][CLS_W-1:0] slot_cls_r;
  logic [DEPTH-1:0][CLS_W-1:0] slot_cls_nxt;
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
  logic push;
  logic pop;
  logic room;
  logic pipe_empty;
  logic [OCC_W-1:0] occupancy;
  logic [OCC_W-1:0] credit;
  logic word_stuck;
  logic [POP_W-1:0] word_ones;
  logic health_fail;
  logic power_fail;
  logic [3:0] status_q;
  unit_status_e status_nxt;
  logic up_fail;
  logic down_end;
  logic [PUF_WORD_W-1:0] head_a;
  logic [PUF_WORD_W-1:0] head_b;

  // SRAM domain
  logic sram_start;
  logic sram_powered;
  logic sram_up_fail;
  logic sram_down_end;
  logic sram_fail;
  logic sram_release;
  logic sram_clk_req;
  logic sram_hs_busy;
  logic sram_hs_fsm_err;
  logic sram_capture;
  logic sram_write_back;
  logic sram_in_flight;
  logic sram_fsm_err;

  // RO domain
  logic ro_start;
  logic ro_clear;
  logic ro_powered;
  logic ro_up_fail;
  logic ro_down_end;
  logic ro_fail;
  logic ro_finish;
  logic ro_clk_req;
  logic ro_hs_busy;
  logic ro_hs_fsm_err;
  logic ro_word_valid;
  logic [PUF_WORD_W-1:0] ro_word;
  logic [CLS_W-1:0] ro_word_cls;
  logic ro_ready;
  logic ro_take;
  logic ro_window_fail;
  logic ro_class0_fail;
  logic ro_busy;
  logic ro_fsm_err;

  // Control state flops
  igp_flop #(
      .WIDTH      (NUM_C),
      .RESET_VALUE(FSM_IDLE)
  ) u_fsm (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (fsm_nxt),
      .o_q    (fsm_r)
  );

  // The bus fields are not used here
  logic unused_cfg;
  assign unused_cfg = ^{i_cfg.nvm_base, i_cfg.bus_retry};

  // Decode events
  assign start = fsm_r[C_IDLE] && i_start;
  assign wipe = i_clear || start || fsm_r[C_DONE];
  assign sram_start = start && !i_cfg.ro_source;
  assign ro_start = start && i_cfg.ro_source;
  assign up_fail = sram_up_fail || ro_up_fail;
  assign down_end = sram_down_end || ro_down_end;
  assign reading = o_puf_cs && !o_puf_we;
  assign push = raw_valid_r;
  assign pipe_empty = !sram_in_flight && !ro_busy && !raw_valid_r && (count_r == '0);

  // Power up, read and power down in the selected domain, then drain and report
  always_comb begin
    fsm_nxt = '0;
    if (fsm_r[C_IDLE]) begin
      if (i_start) begin
        fsm_nxt[C_POWER] = 1'b1;
      end else begin
        fsm_nxt[C_IDLE] = 1'b1;
      end
    end
    if (fsm_r[C_POWER]) begin
      if (up_fail) begin
        fsm_nxt[C_DONE] = 1'b1;
      end else if (down_end) begin
        fsm_nxt[C_DRAIN] = 1'b1;
      end else begin
        fsm_nxt[C_POWER] = 1'b1;
      end
    end
    if (fsm_r[C_DRAIN]) begin
      if (pipe_empty) begin
        fsm_nxt[C_DONE] = 1'b1;
      end else begin
        fsm_nxt[C_DRAIN] = 1'b1;
      end
    end
    if (fsm_r[C_DONE]) begin
      fsm_nxt[C_IDLE] = 1'b1;
    end
    if (i_clear) begin
      fsm_nxt = FSM_IDLE;
    end
  end

  // Options sampled at the start
  always_comb begin
    store_nxt = store_r;
    ro_nxt = ro_r;
    if (i_clear) begin
      store_nxt = 1'b0;
      ro_nxt = 1'b0;
    end else if (start) begin
      store_nxt = i_store;
      ro_nxt = i_cfg.ro_source;
    end
  end

  // SRAM power handshake
  igp_pwr_hs #(
      .TIMER_W(TIMER_W)
  ) u_sram_hs (
      .i_clk     (i_clk),
      .i_sync_clk(i_sync_clk),
      .i_rst_n   (i_rst_n),
      .i_timeout (i_cfg.pwr_timeout),
      .i_settle  (i_cfg.pwr_settle),
      .i_off     (i_cfg.pwr_off),
      .i_clear   (i_clear),
      .i_start   (sram_start),
      .i_release (sram_release),
      .o_powered (sram_powered),
      .o_up_fail (sram_up_fail),
      .o_down_end(sram_down_end),
      .o_fail    (sram_fail),
      .o_pwr_req (o_puf_pwr_req),
      .i_pwr_ack (i_puf_pwr_ack),
      .o_clk_req (sram_clk_req),
      .o_busy    (sram_hs_busy),
      .o_fsm_err (sram_hs_fsm_err)
  );

  // SRAM reads and complement writes
  igp_puf_sram #(
      .DWELL_W(DWELL_W)
  ) u_sram (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_age_enable(i_cfg.age_enable),
      .i_age_dwell (i_cfg.age_dwell),
      .i_clear     (i_clear),
      .i_start     (sram_start),
      .i_done      (fsm_r[C_DONE]),
      .i_powered   (sram_powered),
      .i_pwr_req   (o_puf_pwr_req),
      .i_room      (room),
      .o_release   (sram_release),
      .o_capture   (sram_capture),
      .o_write_back(sram_write_back),
      .o_in_flight (sram_in_flight),
      .o_puf_cs    (o_puf_cs),
      .o_puf_we    (o_puf_we),
      .o_puf_addr  (o_puf_addr),
      .o_fsm_err   (sram_fsm_err)
  );

  // RO power handshake
  igp_pwr_hs #(
      .TIMER_W(TIMER_W)
  ) u_ro_hs (
      .i_clk     (i_clk),
      .i_sync_clk(i_sync_clk),
      .i_rst_n   (i_rst_n),
      .i_timeout (i_cfg.pwr_timeout),
      .i_settle  (i_cfg.pwr_settle),
      .i_off     (i_cfg.pwr_off),
      .i_clear   (i_clear),
      .i_start   (ro_start),
      .i_release (ro_finish),
      .o_powered (ro_powered),
      .o_up_fail (ro_up_fail),
      .o_down_end(ro_down_end),
      .o_fail    (ro_fail),
      .o_pwr_req (o_ro_pwr_req),
      .i_pwr_ack (i_ro_pwr_ack),
      .o_clk_req (ro_clk_req),
      .o_busy    (ro_hs_busy),
      .o_fsm_err (ro_hs_fsm_err)
  );

  // RO measurements. The end of every readout also clears the front end, which
  // stops one that still waits for a power-up that failed.
  assign ro_clear = i_clear || fsm_r[C_DONE];

  igp_puf_ro u_ro (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_clear      (ro_clear),
      .i_start      (ro_start),
      .i_enroll     (!i_store),
      .i_powered    (ro_powered),
      .o_finish     (ro_finish),
      .o_word_valid (ro_word_valid),
      .o_word       (ro_word),
      .o_word_cls   (ro_word_cls),
      .i_word_ready (ro_ready),
      .o_window_fail(ro_window_fail),
      .o_class0_fail(ro_class0_fail),
      .o_ent_req    (o_ent_req),
      .i_ent_ack    (i_ent_ack),
      .i_ent_data   (i_ent_data),
      .o_ro_group   (o_ro_group),
      .o_ro_run     (o_ro_run),
      .o_ro_cs      (o_ro_cs),
      .o_ro_pair    (o_ro_pair),
      .i_ro_rdata   (i_ro_rdata),
      .o_busy       (ro_busy),
      .o_fsm_err    (ro_fsm_err)
  );

  // Admit a word only while a buffer entry is free for it. SRAM reads in flight
  // hold their entry from the read on.
  assign occupancy = OCC_W'(reading) + OCC_W'(sram_capture) + OCC_W'(raw_valid_r) + OCC_W'(count_r);
  assign credit = OCC_W'(DEPTH) + OCC_W'(pop);
  assign room = (occupancy < credit);
  assign ro_ready = room && !i_clear;
  assign ro_take = ro_word_valid && ro_ready;

  // Capture and write-back registers, the only places the raw word is held outside
  // the RO front end. An RO word brings its classes along.
  always_comb begin
    raw_nxt = '0;
    raw_cls_nxt = '0;
    if (sram_capture && !i_clear) begin
      raw_nxt = i_puf_rdata;
    end else if (ro_take) begin
      raw_nxt = ro_word;
      raw_cls_nxt = ro_word_cls;
    end
  end

  assign raw_valid_nxt = (sram_capture || ro_take) && !i_clear;
  assign wdata_nxt = sram_write_back ? ~i_puf_rdata : '0;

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
      (stuck_r > i_cfg.health_stuck) || (ro_r && (ro_window_fail || ro_class0_fail));
  assign power_fail = ro_r ? ro_fail : sram_fail;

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
    slot_cls_nxt = slot_cls_r;
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    count_nxt = count_r;
    out_index_nxt = out_index_r;
    phase_b_nxt = phase_b_r;
    if (wipe) begin
      slot_a_nxt = '0;
      slot_b_nxt = '0;
      slot_cls_nxt = '0;
      wr_ptr_nxt = '0;
      rd_ptr_nxt = '0;
      count_nxt = '0;
      out_index_nxt = '0;
      phase_b_nxt = 1'b0;
    end else begin
      if (push) begin
        slot_a_nxt[wr_ptr_r] = raw_r ^ i_mask;
        slot_b_nxt[wr_ptr_r] = i_mask;
        slot_cls_nxt[wr_ptr_r] = raw_cls_r;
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
      store_r <= 1'b0;
      ro_r <= 1'b0;
      raw_valid_r <= 1'b0;
      raw_r <= '0;
      raw_cls_r <= '0;
      wdata_r <= '0;
      slot_a_r <= '0;
      slot_b_r <= '0;
      slot_cls_r <= '0;
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r <= '0;
      out_index_r <= '0;
      phase_b_r <= 1'b0;
      pushed_r <= 1'b0;
      ones_r <= '0;
      stuck_r <= '0;
    end else begin
      store_r <= store_nxt;
      ro_r <= ro_nxt;
      raw_valid_r <= raw_valid_nxt;
      raw_r <= raw_nxt;
      raw_cls_r <= raw_cls_nxt;
      wdata_r <= wdata_nxt;
      slot_a_r <= slot_a_nxt;
      slot_b_r <= slot_b_nxt;
      slot_cls_r <= slot_cls_nxt;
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
  assign o_word_cls = o_word_valid ? slot_cls_r[rd_ptr_r] : '0;
  assign o_mask_next = push;

  // Share rows in reconstruct mode, share A first
  assign o_ram_req = store_r && (count_r != '0);
  assign o_ram_we = 1'b1;
  assign o_ram_addr = (phase_b_r ? ROW_B0 : ROW_A0) + WRAM_ADDR_W'(out_index_r[PUF_ADDR_W-1:1]);
  assign o_ram_wdata = o_ram_req ? {2{phase_b_r ? head_b : head_a}} : '0;
  assign o_ram_wmask = out_index_r[0] ? ~LOW_HALF : LOW_HALF;

  // PUF SRAM write data
  assign o_puf_wdata = wdata_r;

  // Keep the clock running until both off-times are over, idle or not
  assign o_clk_req = sram_clk_req || ro_clk_req;

  // Result
  assign o_busy = !fsm_r[C_IDLE];
  assign o_done = fsm_r[C_DONE];
  assign o_recov_power = fsm_r[C_DONE] && power_fail;
  assign o_recov_health = fsm_r[C_DONE] && !power_fail && health_fail;
  assign o_fsm_err = !$onehot(
      fsm_r
  ) || sram_hs_fsm_err || sram_fsm_err || ro_hs_fsm_err || ro_fsm_err;

  // Status for the done cycle, taken as the sequencer enters it. A failed power-up sets
  // its flag only in that cycle, so it is taken from the event itself.
  always_comb begin
    status_nxt = unit_status_e'(status_q);
    if (i_clear || start) begin
      status_nxt = UNIT_OK;
    end else if (fsm_nxt[C_DONE]) begin
      if (up_fail || power_fail) begin
        status_nxt = UNIT_POWER;
      end else if (health_fail) begin
        status_nxt = UNIT_HEALTH;
      end else begin
        status_nxt = UNIT_OK;
      end
    end
  end

  igp_flop #(
      .WIDTH      (4),
      .RESET_VALUE(UNIT_OK)
  ) u_status (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (status_nxt),
      .o_q    (status_q)
  );

  assign o_status = unit_status_e'(status_q);

`ifndef SYNTHESIS
  // A clear leaves no response word or share behind
  a_clear_zeroes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_clear |=> (raw_r == '0) && (wdata_r == '0) && (slot_a_r == '0) && (slot_b_r == '0) &&
      (raw_cls_r == '0) && (slot_cls_r == '0));

  // A clear drops both requests and ends every access at once, and so does reset
  a_clear_stops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_clear |=> !o_puf_pwr_req && !o_puf_cs && !o_puf_we && !o_ro_pwr_req && !o_ro_run &&
      !o_ro_cs && (o_ro_group == '0) && (o_ro_pair == '0) && !o_ent_req);

  a_reset_stops :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_puf_pwr_req && !o_puf_cs && !o_puf_we &&
      (o_puf_wdata == '0) && !o_ro_pwr_req && !o_ro_run && !o_ro_cs && (o_ro_group == '0) &&
      (o_ro_pair == '0) && !o_ent_req);

  // Only the selected domain is powered, and its handshake runs only in a readout
  a_one_domain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(sram_hs_busy && ro_hs_busy));

  a_domain_selected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sram_hs_busy |-> !ro_r && !fsm_r[C_IDLE]) and (ro_hs_busy |-> ro_r && !fsm_r[C_IDLE]));

  a_sram_quiet_in_ro :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ro_r |-> !o_puf_cs && !sram_capture);

  a_ro_quiet_in_sram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !ro_r |-> !o_ro_run && !o_ro_cs && !ro_word_valid && !o_ent_req);

  // No read data taken after the power drops
  a_no_read_after_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && $fell(o_puf_pwr_req) |-> !o_puf_cs);

  // Write data only with a write, and each write carries the complement of the word
  // read two cycles before
  a_wdata_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_puf_we |-> (o_puf_wdata == '0));

  a_write_complement :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n, 2) && $past(i_rst_n) && o_puf_we |-> $past(
      reading, 2
  ) && (o_puf_addr == $past(
      o_puf_addr, 2
  )) && (o_puf_wdata == ~$past(
      i_puf_rdata
  )));

  // The raw word and the write data live one cycle, and the raw word always finds a
  // free entry
  a_raw_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !raw_valid_r |-> (raw_r == '0) && (raw_cls_r == '0));

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> ((count_r < FILL_W'(DEPTH)) || pop));

  // Classes only with RO enroll words
  a_cls_ro_enroll :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_word_cls != '0) |-> ro_r && !store_r);

  // The RO front end finishes only in its powered phase
  a_finish_powered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ro_finish |-> ro_powered && ro_r);

  // Store writes reach only the share rows
  a_store_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ram_req |-> (o_ram_we && (o_ram_addr >= ROW_A0) &&
      (o_ram_addr < ROW_B0 + WRAM_ADDR_W'(SHARE_ROWS))));

  // The write request holds until granted. A reset held low for one edge only rises
  // before the assertions run at that edge, so the antecedent checks the reset as well.
  a_ram_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_rst_n && !i_clear && (o_ram_req && !i_ram_gnt) |=> o_ram_req &&
      $stable(
      o_ram_addr
  ) && $stable(
      o_ram_wdata
  ) && $stable(
      o_ram_wmask
  ));

  // The stream holds while stalled
  a_stream_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_rst_n && !i_clear && (o_word_valid && !i_word_ready) |=>
      o_word_valid && $stable(
      o_word_index
  ) && $stable(
      o_word_a
  ) && $stable(
      o_word_b
  ) && $stable(
      o_word_cls
  ));

  // Done is a single pulse
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_done |=> !o_done);
`endif

endmodule
