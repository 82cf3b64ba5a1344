// Enroll path unit testbench

module tb_igp_enroll;
  import igp_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 1000000;
  localparam int unsigned EXTRA_READOUTS = 3;
  localparam int unsigned ALL_READOUTS = READOUTS + EXTRA_READOUTS;
  localparam int unsigned ENT_WORDS = SEED_WORDS + PUF_WORDS;
  localparam int unsigned LANES = PUF_WORDS / 2;
  localparam int unsigned RECORD_SYM_ROWS = REC_ROWS - REC_SYM_ROW0;
  localparam int unsigned TB_CLIENT = WC_HELPER;
  localparam int unsigned STORE_CASE = READOUTS;
  localparam int unsigned FULL_READOUTS = READOUTS + 8;
  localparam int unsigned BOUNCE_DELAY = 2;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned OFF_CYCLES = 16;
  localparam int unsigned LONG_OFF_CYCLES = 1200;
  localparam int unsigned RO_READOUTS = 2;
  localparam int unsigned RO_READS = RO_GROUPS * RO_PAIRS;
  localparam logic [RO_GATE_W-1:0] RO_GATE = RO_GATE_W'(RO_GATE_MIN);
  localparam int unsigned LIMITS = 3;

  // The engine reports done at most this many cycles after its last lane is taken,
  // which the response wipe bounds of an enroll rest on
  localparam int unsigned DONE_AFTER_LAST_LANE = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  config_t cfg;
  logic clear = 1'b0;

  // PUF sequencer on its own gated clock, as in the block
  logic puf_clk;
  logic puf_clk_en;
  logic puf_start = 1'b0;
  logic puf_store = 1'b0;
  logic puf_busy;
  logic puf_clk_req;
  logic puf_done;
  unit_status_e puf_status;
  logic word_valid;
  logic [PUF_ADDR_W-1:0] word_index;
  logic [PUF_WORD_W-1:0] word_a;
  logic [PUF_WORD_W-1:0] word_b;
  logic word_ready;
  logic mask_next;
  logic [PUF_WORD_W-1:0] mask;
  logic puf_cs;
  logic puf_we;
  logic [PUF_ADDR_W-1:0] puf_addr;
  logic [PUF_WORD_W-1:0] puf_wdata;
  logic [PUF_WORD_W-1:0] puf_rdata;
  logic pwr_req;
  logic pwr_ack = 1'b0;
  logic recov_power;
  logic recov_health;
  logic puf_fsm_err;

  // RO array port
  logic ro_pwr_req;
  logic ro_pwr_ack = 1'b0;
  logic [RO_GROUP_W-1:0] ro_group;
  logic ro_run;
  logic ro_cs;
  logic [RO_PAIR_W-1:0] ro_pair;
  logic [RO_DATA_W-1:0] ro_rdata = '0;

  // Entropy port
  logic ent_req;
  logic ent_ack;
  logic [31:0] ent_data;
  logic [NUM_ENT_CLIENTS-1:0] client_ent_req;
  logic [NUM_ENT_CLIENTS-1:0] client_ent_ack;
  logic [31:0] client_ent_data;
  logic seed = 1'b0;
  logic ent_zero = 1'b0;
  logic seed_done;
  logic ent_busy;
  logic ent_fsm_err;

  // Work RAM
  logic wipe = 1'b0;
  logic wipe_busy;
  logic [NUM_WRAM_CLIENTS-1:0] ram_req;
  logic [NUM_WRAM_CLIENTS-1:0] ram_we;
  logic [NUM_WRAM_CLIENTS-1:0][WRAM_ADDR_W-1:0] ram_addr;
  logic [NUM_WRAM_CLIENTS-1:0][WRAM_DATA_W-1:0] ram_wdata;
  logic [NUM_WRAM_CLIENTS-1:0][WRAM_DATA_W-1:0] ram_wmask;
  logic [NUM_WRAM_CLIENTS-1:0] ram_gnt;
  logic [WRAM_DATA_W-1:0] ram_rdata;
  logic wram_busy;
  logic wram_fsm_err;
  logic tb_req = 1'b0;
  logic [WRAM_ADDR_W-1:0] tb_addr = '0;

  // Enrollment engine
  logic enroll_start = 1'b0;
  logic enroll_majority = 1'b0;
  logic enroll_first = 1'b0;
  logic enroll_busy;
  logic enroll_done;
  logic [SYM_INDEX_W-1:0] cw_index;
  logic [RM_N-1:0] cw_bits;
  logic lane_valid;
  logic [LANE_W-1:0] lane_a;
  logic [LANE_W-1:0] lane_b;
  logic lane_last;
  logic lane_ready;
  logic [REFRESH_W-1:0] refresh = '0;
  logic refresh_valid = 1'b1;
  logic [REFRESH_W-1:0] last_refresh = '0;
  bit refresh_seen[logic [REFRESH_W-1:0]];
  logic enroll_fsm_err;

  // Vectors from the Python model
  logic [PUF_WORD_W-1:0] readout_mem[ALL_READOUTS*PUF_WORDS];
  logic [31:0] ent_mem[ENT_WORDS];
  logic [RM_N-1:0] cw_mem[RS_N];
  logic [WRAM_DATA_W-1:0] record_mem[RECORD_SYM_ROWS];
  logic [LANE_W-1:0] lane_mem[LANES];
  logic [7:0] status_mem[EXTRA_READOUTS];
  logic [RO_DATA_W-1:0] ro_count_mem[RO_READOUTS*RO_READS];
  logic [PUF_WORD_W-1:0] ro_word_mem[RO_READOUTS*PUF_WORDS];
  logic [7:0] ro_status_mem[RO_READOUTS];
  logic [15:0] limit_mem[LIMITS];

  int unsigned cycle = 0;
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned monitor_checks = 0;
  int unsigned monitor_errors = 0;
  int unsigned readout_sel = 0;
  int unsigned ent_count = 0;
  int unsigned lane_count = 0;
  int unsigned last_lane_cycle = 0;
  int unsigned ack_delay = 3;
  int unsigned ack_timer = 0;
  int unsigned recov_power_count = 0;
  int unsigned recov_health_count = 0;
  logic switch_ok = 1'b1;
  logic switch_stuck = 1'b0;
  logic switch_bounce = 1'b0;
  int unsigned req_rises = 0;
  bit ro_on = 1'b0;
  int unsigned ro_sel = 0;
  int unsigned ro_reads = 0;
  int unsigned ro_timer = 0;

  // Anti-aging options, and what the SRAM stub saw since the last power-up
  bit age_on = 1'b1;
  int unsigned dwell = 0;
  int unsigned off_cycles = OFF_CYCLES;
  bit [PUF_WORDS-1:0] words_read;
  bit [PUF_WORDS-1:0] words_written;
  bit cleared_since_rise = 1'b0;
  int unsigned rise_cycle = 0;
  int unsigned last_write_cycle = 0;
  int unsigned last_read_cycle = 0;
  int unsigned first_read_cycle = 0;
  int unsigned full_readouts = 0;
  int unsigned max_h = 0;
  int unsigned max_span = 0;

  // Synchronizer model for the off-time check
  logic ack_meta;
  logic ack_seen;
  int unsigned low_run = 0;
  logic req_before = 1'b0;
  logic ent_allow = 1'b0;
  logic lane_allow = 1'b0;

  assign puf_clk_en = puf_busy || puf_clk_req || puf_start || clear || !rst_n;

  igp_cg u_puf_cg (
      .i_clk    (clk),
      .i_en     (puf_clk_en),
      .i_test_en(1'b0),
      .o_clk    (puf_clk)
  );

  igp_puf_seq u_puf (
      .i_clk         (puf_clk),
      .i_sync_clk    (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_clear       (clear),
      .i_start       (puf_start),
      .i_store       (puf_store),
      .o_busy        (puf_busy),
      .o_clk_req     (puf_clk_req),
      .o_done        (puf_done),
      .o_status      (puf_status),
      .o_word_valid  (word_valid),
      .o_word_index  (word_index),
      .o_word_a      (word_a),
      .o_word_b      (word_b),
      .o_word_cls    (),
      .i_word_ready  (word_ready),
      .o_mask_next   (mask_next),
      .i_mask        (mask),
      .o_ram_req     (ram_req[WC_PUF]),
      .o_ram_we      (ram_we[WC_PUF]),
      .o_ram_addr    (ram_addr[WC_PUF]),
      .o_ram_wdata   (ram_wdata[WC_PUF]),
      .o_ram_wmask   (ram_wmask[WC_PUF]),
      .i_ram_gnt     (ram_gnt[WC_PUF]),
      .o_ent_req     (client_ent_req[EC_RO]),
      .i_ent_ack     (client_ent_ack[EC_RO]),
      .i_ent_data    (client_ent_data),
      .o_puf_cs      (puf_cs),
      .o_puf_we      (puf_we),
      .o_puf_addr    (puf_addr),
      .o_puf_wdata   (puf_wdata),
      .i_puf_rdata   (puf_rdata),
      .o_puf_pwr_req (pwr_req),
      .i_puf_pwr_ack (pwr_ack),
      .o_ro_pwr_req  (ro_pwr_req),
      .i_ro_pwr_ack  (ro_pwr_ack),
      .o_ro_group    (ro_group),
      .o_ro_run      (ro_run),
      .o_ro_cs       (ro_cs),
      .o_ro_pair     (ro_pair),
      .i_ro_rdata    (ro_rdata),
      .o_recov_power (recov_power),
      .o_recov_health(recov_health),
      .o_fsm_err     (puf_fsm_err)
  );

  igp_entropy u_entropy (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_clear    (clear),
      .o_ent_req  (ent_req),
      .i_ent_ack  (ent_ack),
      .i_ent_data (ent_data),
      .i_req      (client_ent_req),
      .o_ack      (client_ent_ack),
      .o_data     (client_ent_data),
      .i_seed     (seed),
      .o_seed_done(seed_done),
      .i_mask_next(mask_next),
      .o_mask     (mask),
      .o_busy     (ent_busy),
      .o_fsm_err  (ent_fsm_err)
  );

  igp_wram u_wram (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_wipe     (wipe),
      .o_wipe_busy(wipe_busy),
      .i_req      (ram_req),
      .i_we       (ram_we),
      .i_addr     (ram_addr),
      .i_wdata    (ram_wdata),
      .i_wmask    (ram_wmask),
      .o_gnt      (ram_gnt),
      .o_rdata    (ram_rdata),
      .o_busy     (wram_busy),
      .o_fsm_err  (wram_fsm_err)
  );

  igp_enroll u_enroll (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_clear        (clear),
      .i_start        (enroll_start),
      .i_majority     (enroll_majority),
      .i_first        (enroll_first),
      .i_ro           (1'b0),
      .o_busy         (enroll_busy),
      .o_done         (enroll_done),
      .i_word_valid   (word_valid),
      .i_word_index   (word_index),
      .i_word_a       (word_a),
      .i_word_b       (word_b),
      .i_word_cls     ('0),
      .o_word_ready   (word_ready),
      .o_ram_req      (ram_req[WC_ENROLL]),
      .o_ram_we       (ram_we[WC_ENROLL]),
      .o_ram_addr     (ram_addr[WC_ENROLL]),
      .o_ram_wdata    (ram_wdata[WC_ENROLL]),
      .o_ram_wmask    (ram_wmask[WC_ENROLL]),
      .i_ram_gnt      (ram_gnt[WC_ENROLL]),
      .i_ram_rdata    (ram_rdata),
      .o_ent_req      (client_ent_req[EC_ENROLL]),
      .i_ent_ack      (client_ent_ack[EC_ENROLL]),
      .i_ent_data     (client_ent_data),
      .o_cw_index     (cw_index),
      .i_cw_bits      (cw_bits),
      .o_lane_valid   (lane_valid),
      .o_lane_a       (lane_a),
      .o_lane_b       (lane_b),
      .o_lane_last    (lane_last),
      .i_lane_ready   (lane_ready),
      .i_refresh      (refresh),
      .i_refresh_valid(refresh_valid),
      .o_fsm_err      (enroll_fsm_err)
  );

  // Idle clients: the encoder, keystream and engine slots, and the testbench reader on the
  // helper slot
  assign client_ent_req[EC_ENCODER] = 1'b0;
  assign client_ent_req[EC_KEYSTREAM] = 1'b0;
  assign client_ent_req[EC_PKA] = 1'b0;
  assign ram_req[WC_ENCODER] = 1'b0;
  assign ram_we[WC_ENCODER] = 1'b0;
  assign ram_addr[WC_ENCODER] = '0;
  assign ram_wdata[WC_ENCODER] = '0;
  assign ram_wmask[WC_ENCODER] = '0;
  assign ram_req[WC_PKA] = 1'b0;
  assign ram_we[WC_PKA] = 1'b0;
  assign ram_addr[WC_PKA] = '0;
  assign ram_wdata[WC_PKA] = '0;
  assign ram_wmask[WC_PKA] = '0;
  assign ram_req[TB_CLIENT] = tb_req;
  assign ram_we[TB_CLIENT] = 1'b0;
  assign ram_addr[TB_CLIENT] = tb_addr;
  assign ram_wdata[TB_CLIENT] = '0;
  assign ram_wmask[TB_CLIENT] = '0;

  // Configuration, short waits to keep the run short
  always_comb begin
    cfg = '0;
    cfg.pwr_timeout = 16'd200;
    cfg.pwr_settle = 16'd8;
    cfg.pwr_off = 16'(off_cycles);
    cfg.health_hw_min = 13'(limit_mem[0]);
    cfg.health_hw_max = 13'(limit_mem[1]);
    cfg.health_stuck = 8'(limit_mem[2]);
    cfg.age_enable = age_on;
    cfg.age_dwell = 16'(dwell);
    cfg.ro_source = ro_on;
    cfg.ro_gate = RO_GATE;
    cfg.ro_class0_max = RO_CLASS0_MAX_RESET;
    cfg.ro_t1 = RO_T1_RESET;
    cfg.ro_t2 = RO_T2_RESET;
    cfg.ro_t3 = RO_T3_RESET;
    cfg.ro_window_min = RO_WINDOW_MIN_RESET;
    cfg.ro_window_max = RO_WINDOW_MAX_RESET;
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // Random stalls of the entropy source and the lane sink
  always @(posedge clk) begin
    ent_allow  <= ($urandom_range(2) == 0);
    lane_allow <= ($urandom_range(3) != 0);
  end

  assign ent_ack = ent_req && ent_allow;
  assign ent_data = ent_zero ? '0 : (ent_count < ENT_WORDS) ? ent_mem[ent_count] : 32'hdead_beef;
  assign cw_bits = (cw_index < RS_N) ? cw_mem[cw_index] : '0;
  assign lane_ready = lane_allow;

  always @(posedge clk) begin
    if (rst_n && ent_ack) begin
      ent_count <= ent_count + 1;
    end
  end

  // Power switch: the acknowledge follows the request after a few cycles, or a bouncing
  // switch raises it on its own
  always @(posedge clk) begin
    if (!rst_n) begin
      pwr_ack   <= 1'b0;
      ack_timer <= 0;
    end else if (switch_bounce) begin
      pwr_ack   <= 1'b1;
      ack_timer <= 0;
    end else if (switch_ok && (pwr_req != pwr_ack) && !(switch_stuck && pwr_ack)) begin
      if (ack_timer >= ack_delay) begin
        pwr_ack   <= pwr_req;
        ack_timer <= 0;
      end else begin
        ack_timer <= ack_timer + 1;
      end
    end else begin
      ack_timer <= 0;
    end
  end

  // PUF SRAM: data one cycle after the read, unknown without power. A write must
  // carry the complement of the word read, once per word and power-up, and only with
  // anti-aging on. No word is read again after its write.
  always @(posedge clk) begin
    puf_rdata <= 'x;
    if (rst_n && pwr_req && !req_before) begin
      words_read <= '0;
      words_written <= '0;
    end else if (rst_n && puf_cs) begin
      if (!pwr_ack || !pwr_req) begin
        $error("PUF access at word %0d without power", puf_addr);
        monitor_errors <= monitor_errors + 1;
      end
      if (puf_addr >= PUF_WORDS) begin
        $error("PUF access at word %0d beyond the SRAM", puf_addr);
        monitor_errors <= monitor_errors + 1;
      end else if (puf_we) begin
        if (!age_on) begin
          $error("PUF write at word %0d with anti-aging off", puf_addr);
          monitor_errors <= monitor_errors + 1;
        end
        if (!words_read[puf_addr] || words_written[puf_addr]) begin
          $error("PUF write at word %0d: read %b, written %b", puf_addr, words_read[puf_addr],
                 words_written[puf_addr]);
          monitor_errors <= monitor_errors + 1;
        end
        if (puf_wdata !== ~readout_mem[readout_sel*PUF_WORDS+puf_addr]) begin
          $error("PUF write at word %0d: %h, expected %h", puf_addr, puf_wdata,
                 ~readout_mem[readout_sel*PUF_WORDS+puf_addr]);
          monitor_errors <= monitor_errors + 1;
        end
        words_written[puf_addr] <= 1'b1;
        last_write_cycle <= cycle;
        monitor_checks <= monitor_checks + 1;
      end else begin
        if (words_read[puf_addr] || words_written[puf_addr]) begin
          $error("PUF read at word %0d: read %b, written %b", puf_addr, words_read[puf_addr],
                 words_written[puf_addr]);
          monitor_errors <= monitor_errors + 1;
        end
        if (puf_addr == 0) begin
          first_read_cycle <= cycle;
        end
        words_read[puf_addr] <= 1'b1;
        last_read_cycle <= cycle;
        puf_rdata <= readout_mem[readout_sel*PUF_WORDS+puf_addr];
      end
    end
    if (rst_n && !(puf_cs && puf_we) && (puf_we || (puf_wdata !== '0))) begin
      $error("write enable %b or data %h without a write", puf_we, puf_wdata);
      monitor_errors <= monitor_errors + 1;
    end
  end

  // Return the counts of the pair read in the cycle after the read, from the model's
  // readout of the selected case. A read without power is an error.
  always @(posedge clk) begin
    ro_rdata <= {~cycle[15:0], cycle[15:0]};
    if (rst_n && ro_cs) begin
      if (!ro_pwr_req || !ro_pwr_ack || (ro_group >= RO_GROUPS)) begin
        $error("RO read of group %0d pair %0d without power or beyond the array", ro_group,
               ro_pair);
        monitor_errors <= monitor_errors + 1;
      end else begin
        ro_rdata <= ro_count_mem[ro_sel*RO_READS+ro_group*RO_PAIRS+ro_pair];
      end
      ro_reads <= ro_reads + 1;
    end
  end

  // Follow the RO request with the acknowledge after a few cycles
  always @(posedge clk) begin
    if (!rst_n) begin
      ro_pwr_ack <= 1'b0;
      ro_timer   <= 0;
    end else if (ro_pwr_req != ro_pwr_ack) begin
      if (ro_timer >= ack_delay) begin
        ro_pwr_ack <= ro_pwr_req;
        ro_timer   <= 0;
      end else begin
        ro_timer <= ro_timer + 1;
      end
    end else begin
      ro_timer <= 0;
    end
  end

  // Request timing. The request rises only after the synchronized acknowledge was low
  // for the off-time. After a full readout it falls H + dwell cycles after the last
  // write with anti-aging on, and in the cycle after the last read data without it.
  always @(posedge clk) begin
    ack_meta   <= pwr_ack;
    ack_seen   <= ack_meta;
    req_before <= pwr_req;
    if (!rst_n) begin
      ack_meta <= 1'b0;
      ack_seen <= 1'b0;
      req_before <= 1'b0;
      low_run <= 0;
    end else begin
      low_run <= (ack_seen || pwr_req) ? 0 : low_run + 1;
      if (clear && pwr_req) begin
        cleared_since_rise <= 1'b1;
      end
      if (pwr_req && !req_before) begin
        if (low_run < cfg.pwr_off) begin
          $error("request rose after %0d off cycles, %0d needed", low_run, cfg.pwr_off);
          monitor_errors <= monitor_errors + 1;
        end
        monitor_checks <= monitor_checks + 1;
        rise_cycle <= cycle;
        cleared_since_rise <= 1'b0;
      end
      if (!pwr_req && req_before && !cleared_since_rise && words_read[PUF_WORDS-1]) begin
        check_fall();
      end
    end
  end

  task automatic check_fall();
    int unsigned h;
    int unsigned expected;
    h = last_write_cycle - rise_cycle + 1;
    if (age_on) begin
      expected = last_write_cycle + h + dwell + 1;
      if (words_written != '1) begin
        $error("power-up ended with %0d of %0d words written", $countones(words_written),
               PUF_WORDS);
        monitor_errors <= monitor_errors + 1;
      end
      if (h > max_h) max_h = h;
      if (last_write_cycle - first_read_cycle + 1 > max_span) begin
        max_span = last_write_cycle - first_read_cycle + 1;
      end
    end else begin
      expected = last_read_cycle + 2;
      if (words_written != '0) begin
        $error("%0d words written with anti-aging off", $countones(words_written));
        monitor_errors <= monitor_errors + 1;
      end
    end
    if (cycle != expected) begin
      $error("request fell in cycle %0d, expected %0d (rise %0d, dwell %0d)", cycle, expected,
             rise_cycle, dwell);
      monitor_errors <= monitor_errors + 1;
    end
    monitor_checks <= monitor_checks + 1;
    full_readouts++;
  endtask

  // Fresh refresh word every cycle, each one noted for the lane check
  always @(posedge clk) begin
    logic [REFRESH_W-1:0] word;
    word = {$urandom, $urandom};
    refresh <= word;
    refresh_seen[word] = 1'b1;
  end

  // Keccak side: compare every lane with the model's response
  always @(posedge clk) begin
    if (rst_n && lane_valid && lane_ready) begin
      if (lane_count >= LANES) begin
        $error("lane %0d beyond the response", lane_count);
        monitor_errors <= monitor_errors + 1;
      end else begin
        // Share B is a driven refresh word, fresh for every lane
        if ((lane_a ^ lane_b) !== lane_mem[lane_count]) begin
          $error("lane %0d: A ^ B %h, expected %h", lane_count, lane_a ^ lane_b,
                 lane_mem[lane_count]);
          monitor_errors <= monitor_errors + 1;
        end
        if (!refresh_seen.exists(lane_b)) begin
          $error("lane %0d: share B %h is no driven refresh word", lane_count, lane_b);
          monitor_errors <= monitor_errors + 1;
        end else if (lane_count != 0 && lane_b === last_refresh) begin
          $error("lane %0d: refresh word %h of the lane before used again", lane_count, lane_b);
          monitor_errors <= monitor_errors + 1;
        end
        last_refresh <= lane_b;
        if (lane_last !== (lane_count == LANES - 1)) begin
          $error("lane %0d: last flag %b", lane_count, lane_last);
          monitor_errors <= monitor_errors + 1;
        end
      end
      monitor_checks <= monitor_checks + 3;
      lane_count <= lane_count + 1;
      last_lane_cycle <= cycle;
    end
  end

  // Alert pulses and power requests
  always @(posedge clk) begin
    if (rst_n && pwr_req && !$past(pwr_req)) begin
      req_rises <= req_rises + 1;
    end
    if (rst_n && recov_power) begin
      recov_power_count <= recov_power_count + 1;
    end
    if (rst_n && recov_health) begin
      recov_health_count <= recov_health_count + 1;
    end
  end

  // No unit reports a broken state
  always @(posedge clk) begin
    if (rst_n && (puf_fsm_err || ent_fsm_err || wram_fsm_err || enroll_fsm_err)) begin
      $error("one-hot check failed");
      monitor_errors <= monitor_errors + 1;
    end
  end

  // Datapath registers that may hold response data
  function automatic bit enroll_secrets_clear();
    return (u_enroll.buffer_r == '0) && (u_enroll.carry_r == '0) && (u_enroll.stage_a_r == '0) &&
        (u_enroll.stage_b_r == '0) && (u_enroll.tie_r == '0) && (u_enroll.response_r == '0) &&
        (u_enroll.offset_r == '0) && (u_enroll.class_r == '0);
  endfunction

  function automatic bit puf_secrets_clear();
    return (u_puf.raw_r == '0) && (u_puf.slot_a_r == '0) && (u_puf.slot_b_r == '0) &&
        (u_puf.ones_r == '0) && (u_puf.stuck_r == '0);
  endfunction

  // Cycles from the first read to the last write, or to the last read with anti-aging off
  function automatic int unsigned access_span();
    return (age_on ? last_write_cycle : last_read_cycle) - first_read_cycle + 1;
  endfunction

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  task automatic read_row(input int unsigned row, output logic [WRAM_DATA_W-1:0] data);
    @(negedge clk);
    tb_req  = 1'b1;
    tb_addr = WRAM_ADDR_W'(row);
    @(posedge clk);
    while (!ram_gnt[TB_CLIENT]) begin
      @(posedge clk);
    end
    @(negedge clk);
    tb_req = 1'b0;
    data   = ram_rdata;
  endtask

  task automatic pulse(ref logic signal);
    @(negedge clk);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
  endtask

  // Run one readout and return its status
  task automatic readout(input int unsigned sel, input bit store, input bit with_enroll,
                         input bit first, output unit_status_e status);
    bit puf_seen;
    bit enroll_seen;
    readout_sel = sel;
    ack_delay   = $urandom_range(1, 6);
    if (age_on) begin
      dwell = ($urandom_range(2) == 0) ? 0 : $urandom_range(1, 80);
    end
    @(negedge clk);
    puf_store = store;
    puf_start = 1'b1;
    enroll_start = with_enroll;
    enroll_majority = 1'b0;
    enroll_first = first;
    @(negedge clk);
    puf_start = 1'b0;
    enroll_start = 1'b0;
    puf_seen = 1'b0;
    enroll_seen = !with_enroll;
    status = UNIT_OK;
    while (!(puf_seen && enroll_seen)) begin
      @(posedge clk);
      if (puf_done) begin
        puf_seen = 1'b1;
        status   = puf_status;
      end
      if (enroll_done) begin
        enroll_seen = 1'b1;
      end
    end
  endtask

  initial begin
    logic [WRAM_DATA_W-1:0] row;
    unit_status_e status;
    int unsigned nonzero_rows;
    int unsigned masked_words;
    logic [PUF_WORD_W-1:0] raw;
    logic [PUF_WORD_W-1:0] share_a;
    logic [PUF_WORD_W-1:0] share_b;
    logic [WRAM_DATA_W-1:0] row_a;
    logic [PUF_WORD_W-1:0] mask_before;
    int unsigned store_start;
    int unsigned rises_before;
    int unsigned reset_end;
    int unsigned pass_start;
    int unsigned longest_readout;

    if ($test$plusargs("igp_age_off")) begin
      age_on = 1'b0;
    end
    $display("anti-aging %s", age_on ? "on" : "off");
    $readmemh("readouts.hex", readout_mem);
    $readmemh("entropy.hex", ent_mem);
    $readmemh("cw.hex", cw_mem);
    $readmemh("record.hex", record_mem);
    $readmemh("lanes.hex", lane_mem);
    $readmemh("status.hex", status_mem);
    $readmemh("seq_ro_counts.hex", ro_count_mem);
    $readmemh("seq_ro_words.hex", ro_word_mem);
    $readmemh("seq_ro_status.hex", ro_status_mem);
    $readmemh("limits.hex", limit_mem);
    $display("health limits: %0d to %0d ones, %0d stuck words", limit_mem[0], limit_mem[1],
             limit_mem[2]);

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // The wipe runs by itself after reset
    @(posedge clk);
    check(wipe_busy, "no wipe in the first cycle after reset");
    while (wipe_busy) begin
      @(posedge clk);
    end
    nonzero_rows = 0;
    for (int unsigned r = 0; r < WRAM_ROWS; r++) begin
      read_row(r, row);
      if (row !== '0) begin
        nonzero_rows++;
      end
    end
    check(nonzero_rows == 0, $sformatf("%0d rows not zero after the wipe", nonzero_rows));
    $display("wipe: all %0d rows zero", WRAM_ROWS);

    // Seed the mask generator
    pulse(seed);
    while (!seed_done) begin
      @(posedge clk);
    end
    check(ent_count == SEED_WORDS, $sformatf("seed took %0d words", ent_count));
    $display("seed: %0d entropy words", ent_count);

    // Sixteen readouts into the count planes
    longest_readout = 0;
    for (int unsigned r = 0; r < READOUTS; r++) begin
      pass_start = cycle;
      readout(r, 1'b0, 1'b1, r == 0, status);
      if (cycle - pass_start > longest_readout) begin
        longest_readout = cycle - pass_start;
      end
      check(status == UNIT_OK, $sformatf("readout %0d status %0d", r, status));
      @(posedge clk);
      check(puf_secrets_clear() && enroll_secrets_clear(), $sformatf(
            "readout %0d left data in the sequencer or the engine", r));
      $display("readout %0d: status %0d, %0d cycles from first read to last access, cycle %0d", r,
               status, access_span(), cycle);
    end
    check(ent_count == SEED_WORDS, "entropy drawn during the readouts");
    $display("readouts: longest %0d cycles from start to done", longest_readout);

    // Majority pass
    @(negedge clk);
    pass_start = cycle;
    enroll_start = 1'b1;
    enroll_majority = 1'b1;
    @(negedge clk);
    enroll_start = 1'b0;
    while (!enroll_done) begin
      @(posedge clk);
    end
    check(cycle - last_lane_cycle <= DONE_AFTER_LAST_LANE, $sformatf(
          "done %0d cycles after the last lane", cycle - last_lane_cycle));
    $display("majority: %0d cycles from start to done, done %0d cycles after the last lane",
             cycle - pass_start, cycle - last_lane_cycle);
    @(negedge clk);
    enroll_majority = 1'b0;
    @(posedge clk);
    check(enroll_secrets_clear(), "enroll registers hold data after done");
    check(lane_count == LANES, $sformatf("%0d lanes sent", lane_count));
    check(ent_count == ENT_WORDS, $sformatf("%0d entropy words drawn", ent_count));
    $display("majority: %0d lanes, %0d entropy words, cycle %0d", lane_count, ent_count, cycle);

    // Record rows and pad rows against the model
    for (int unsigned r = 0; r < RECORD_SYM_ROWS; r++) begin
      read_row(REC_SYM_ROW0 + r, row);
      check(row === record_mem[r], $sformatf(
            "record row %0d: %h, expected %h", REC_SYM_ROW0 + r, row, record_mem[r]));
    end
    $display("record: %0d rows compared", RECORD_SYM_ROWS);

    // Wipe before the reconstruct-side cases
    pulse(wipe);
    @(posedge clk);
    while (wipe_busy) begin
      @(posedge clk);
    end

    // Store mode: the shares recombine to the raw words
    mask_before = mask;
    store_start = cycle;
    readout(STORE_CASE, 1'b1, 1'b0, 1'b0, status);
    $display("store: readout took %0d cycles, %0d from first read to last access",
             cycle - store_start, access_span());
    check(status == unit_status_e'(status_mem[0]), $sformatf("store status %0d", status));
    check(mask != mask_before, "mask did not advance");
    masked_words = 0;
    for (int unsigned w = 0; w < PUF_WORDS; w++) begin
      read_row(SHARE_A_ROW0 + w / 2, row_a);
      read_row(SHARE_B_ROW0 + w / 2, row);
      share_a = row_a[PUF_WORD_W*(w%2)+:PUF_WORD_W];
      share_b = row[PUF_WORD_W*(w%2)+:PUF_WORD_W];
      raw = readout_mem[STORE_CASE*PUF_WORDS+w];
      check((share_a ^ share_b) === raw, $sformatf(
            "word %0d: shares %h %h, raw %h", w, share_a, share_b, raw));
      if (share_a != raw) begin
        masked_words++;
      end
    end
    check(masked_words > PUF_WORDS - 4, $sformatf("only %0d words masked", masked_words));
    $display("store: %0d words in two shares, %0d masked", PUF_WORDS, masked_words);

    // Health failures
    for (int unsigned c = 1; c < EXTRA_READOUTS; c++) begin
      int unsigned health_before;
      health_before = recov_health_count;
      readout(STORE_CASE + c, 1'b1, 1'b0, 1'b0, status);
      check(status == unit_status_e'(status_mem[c]), $sformatf(
            "health case %0d: status %0d", c, status));
      @(posedge clk);
      check(recov_health_count == health_before + ((status_mem[c] == 8'(UNIT_HEALTH)) ? 1 : 0),
            "health alert count");
      $display("health case %0d: status %0d", c, status);
    end

    // Power timeout
    switch_ok = 1'b0;
    readout(STORE_CASE, 1'b1, 1'b0, 1'b0, status);
    check(status == UNIT_POWER, $sformatf("timeout status %0d", status));
    check(!pwr_req, "power request held after a timeout");
    @(posedge clk);
    check(recov_power_count == 1, "power alert count");
    switch_ok = 1'b1;
    $display("power timeout: status %0d", status);

    // The acknowledge stays high after the request falls
    switch_stuck = 1'b1;
    readout(STORE_CASE, 1'b1, 1'b0, 1'b0, status);
    check(status == UNIT_POWER, $sformatf("fall timeout status %0d", status));
    check(pwr_ack && !pwr_req, "switch did not stay on");
    $display("fall timeout: status %0d", status);

    // No power-up while the acknowledge is still high
    rises_before = req_rises;
    readout(STORE_CASE, 1'b1, 1'b0, 1'b0, status);
    check(status == UNIT_POWER, $sformatf("busy switch status %0d", status));
    check(req_rises == rises_before, "request raised while the acknowledge was high");
    @(posedge clk);
    check(recov_power_count == 3, $sformatf("%0d power alerts", recov_power_count));
    switch_stuck = 1'b0;
    $display("switch still on: status %0d, no request", status);

    // The acknowledge rises again on its own during the off-time
    readout_sel = STORE_CASE;
    @(negedge clk);
    puf_store = 1'b1;
    puf_start = 1'b1;
    @(negedge clk);
    puf_start = 1'b0;
    while (!pwr_req) begin
      @(posedge clk);
    end
    while (pwr_req || pwr_ack) begin
      @(posedge clk);
    end
    repeat (BOUNCE_DELAY) @(posedge clk);
    @(negedge clk);
    switch_bounce = 1'b1;
    while (!puf_done) begin
      @(posedge clk);
    end
    check(puf_status == UNIT_POWER, $sformatf("bounce status %0d", puf_status));
    @(posedge clk);
    check(recov_power_count == 4, $sformatf("%0d power alerts", recov_power_count));
    @(negedge clk);
    switch_bounce = 1'b0;
    $display("switch bounced in the off-time: status %0d", puf_status);

    // Clear in the middle of an accumulating readout drops the power request at once
    readout_sel = STORE_CASE;
    @(negedge clk);
    puf_store = 1'b0;
    puf_start = 1'b1;
    enroll_start = 1'b1;
    enroll_first = 1'b0;
    @(negedge clk);
    puf_start = 1'b0;
    enroll_start = 1'b0;
    while (!puf_cs) begin
      @(posedge clk);
    end
    repeat (40) @(posedge clk);
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    check(!pwr_req && !puf_busy && !puf_cs && !puf_we && (puf_wdata == '0),
          "clear left the sequencer running");
    check(puf_secrets_clear(), "clear left shares in the sequencer");
    check(!enroll_busy && enroll_secrets_clear(), "clear left the engine running or holding data");
    check(mask == '0, "clear left a mask");
    $display("clear: sequencer idle, power request low");

    // A readout after the clear starts once the acknowledge is low again
    readout(STORE_CASE, 1'b1, 1'b0, 1'b0, status);
    check(status == UNIT_OK, $sformatf("readout after clear: status %0d", status));

    // An all-zero seed still gives masks that change the shares
    @(negedge clk);
    ent_zero = 1'b1;
    pulse(seed);
    while (!seed_done) begin
      @(posedge clk);
    end
    @(negedge clk);
    ent_zero = 1'b0;
    readout(STORE_CASE, 1'b1, 1'b0, 1'b0, status);
    check(status == UNIT_OK, $sformatf("readout after a zero seed: status %0d", status));
    masked_words = 0;
    for (int unsigned w = 0; w < PUF_WORDS; w++) begin
      read_row(SHARE_A_ROW0 + w / 2, row_a);
      read_row(SHARE_B_ROW0 + w / 2, row);
      share_a = row_a[PUF_WORD_W*(w%2)+:PUF_WORD_W];
      share_b = row[PUF_WORD_W*(w%2)+:PUF_WORD_W];
      raw = readout_mem[STORE_CASE*PUF_WORDS+w];
      check((share_a ^ share_b) === raw, $sformatf(
            "zero seed, word %0d: shares %h %h, raw %h", w, share_a, share_b, raw));
      if (share_a != raw) begin
        masked_words++;
      end
    end
    check(masked_words > PUF_WORDS - 4, $sformatf("zero seed: only %0d words masked", masked_words
          ));
    $display("zero seed: %0d words masked", masked_words);

    // Run two RO reconstructs. The shares of a sound array recombine to the model's
    // compare words, and a dead oscillator fails the count window.
    for (int unsigned c = 0; c < RO_READOUTS; c++) begin
      int unsigned health_before;
      int unsigned reads_before;
      health_before = recov_health_count;
      reads_before = ro_reads;
      rises_before = req_rises;
      ro_sel = c;
      ro_on = 1'b1;
      readout(STORE_CASE, 1'b1, 1'b0, 1'b0, status);
      @(negedge clk);
      ro_on = 1'b0;
      check(status == unit_status_e'(ro_status_mem[c]), $sformatf(
            "RO case %0d: status %0d, expected %0d", c, status, ro_status_mem[c]));
      check(recov_health_count == health_before + ((ro_status_mem[c] == 8'(UNIT_HEALTH)) ? 1 : 0),
            $sformatf("RO case %0d: health alert count", c));
      check(ro_reads - reads_before == RO_READS, $sformatf(
            "RO case %0d: %0d reads", c, ro_reads - reads_before));
      check(req_rises == rises_before, $sformatf("RO case %0d: SRAM request raised", c));
      check(!ro_pwr_req, $sformatf("RO case %0d: RO request held after done", c));
      if (ro_status_mem[c] == 8'(UNIT_OK)) begin
        masked_words = 0;
        for (int unsigned w = 0; w < PUF_WORDS; w++) begin
          read_row(SHARE_A_ROW0 + w / 2, row_a);
          read_row(SHARE_B_ROW0 + w / 2, row);
          share_a = row_a[PUF_WORD_W*(w%2)+:PUF_WORD_W];
          share_b = row[PUF_WORD_W*(w%2)+:PUF_WORD_W];
          raw = ro_word_mem[c*PUF_WORDS+w];
          check((share_a ^ share_b) === raw, $sformatf(
                "RO case %0d, word %0d: shares %h %h, compare word %h", c, w, share_a, share_b, raw
                ));
          if (share_a != raw) begin
            masked_words++;
          end
        end
        check(masked_words > PUF_WORDS - 4, $sformatf(
              "RO case %0d: only %0d words masked", c, masked_words));
      end
      $display("RO case %0d: status %0d, %0d reads, cycle %0d", c, status, ro_reads - reads_before,
               cycle);
    end

    // Reset in the middle of the readout stops every access from the first reset cycle.
    // The first request after reset waits for an off-time longer than the wipe.
    readout_sel = STORE_CASE;
    @(negedge clk);
    puf_store = 1'b1;
    puf_start = 1'b1;
    @(negedge clk);
    puf_start = 1'b0;
    while (!(age_on ? puf_we : puf_cs)) begin
      @(posedge clk);
    end
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    check(!pwr_req && !puf_cs && !puf_we && (puf_wdata == '0) && puf_secrets_clear(),
          "reset left an access, the request or data in the sequencer");
    off_cycles = LONG_OFF_CYCLES;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    reset_end = cycle;
    @(posedge clk);
    while (wipe_busy) begin
      @(posedge clk);
    end
    rises_before = req_rises;
    readout(STORE_CASE, 1'b1, 1'b0, 1'b0, status);
    check(status == unit_status_e'(status_mem[0]), $sformatf(
          "readout after reset: status %0d", status));
    check(req_rises == rises_before + 1, "no single power-up after reset");
    check(rise_cycle - reset_end > LONG_OFF_CYCLES, $sformatf(
          "request rose %0d cycles after reset", rise_cycle - reset_end));
    $display("reset: request rose %0d cycles after reset, status %0d", rise_cycle - reset_end,
             status);

    // Every readout that ran to its end was timed
    check(full_readouts == FULL_READOUTS, $sformatf(
          "%0d of %0d readouts timed", full_readouts, FULL_READOUTS));
    if (age_on) begin
      $display("anti-aging: largest H %0d cycles, largest first read to last write %0d cycles",
               max_h, max_span);
    end

    repeat (4) @(posedge clk);
    checks += monitor_checks;
    errors += monitor_errors;
    if (errors == 0) begin
      $display("TEST PASSED: %0d checks", checks);
    end else begin
      $error("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
