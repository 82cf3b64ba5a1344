// APB register file

module igp_apb_regs
  import igp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic [31:0] o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,

    // Configuration and interrupt
    output config_t o_cfg,
    output logic    o_irq,

    // Command queue
    output logic           o_cmd_push,
    output command_t       o_cmd,
    input  logic           i_cmd_full,
    input  logic     [2:0] i_cmd_count,

    // Result queue
    output logic          o_res_pop,
    input  result_t       i_res_head,
    input  logic          i_res_empty,
    input  logic    [2:0] i_res_count,
    input  logic          i_res_push,

    // Dispatcher status
    input logic       i_running,
    input logic       i_locked,
    input logic [2:0] i_discarded,

    // Zeroize and alerts
    output logic                 o_zeroize_req,
    input  logic                 i_zeroize_active,
    output logic                 o_zeroize_settling,
    input  logic                 i_fatal,
    input  logic [NUM_RECOV-1:0] i_recov_cause,
    input  logic [NUM_FATAL-1:0] i_fatal_cause,
    input  logic                 i_recov_new,
    output logic [NUM_RECOV-1:0] o_recov_clear,

    // Work RAM and vault status
    input logic                               i_wipe_busy,
    input logic                               i_root_valid,
    input logic [NUM_SLOTS-1:0]               i_slot_valid,
    input logic [NUM_SLOTS-1:0]               i_slot_locked,
    input logic [NUM_SLOTS-1:0][POLICY_W-1:0] i_slot_policy,

    // Measurement register and ATTEST_OUT
    input logic [MEASURE_W-1:0] i_measure,
    input logic [    OUT_W-1:0] i_attest_out
);

  localparam int unsigned LABEL_WORDS = LABEL_W / 32;
  localparam int unsigned MEASURE_WORDS = MEASURE_W / 32;
  localparam int unsigned OUT_WORDS = OUT_W / 32;

  // Word of the register map at a byte address
  function automatic int unsigned word_of(logic [11:0] address);
    return int'(address) >> 2;
  endfunction

  localparam int unsigned MAP_WORDS = word_of(REG_ATTEST_OUT0) + OUT_WORDS;
  localparam int unsigned MAP_INDEX_W = $clog2(MAP_WORDS);

  // Words of the configuration registers, which refuse a write while a command runs
  function automatic logic [MAP_WORDS-1:0] config_words();
    logic [MAP_WORDS-1:0] mask;
    mask = '0;
    mask[word_of(REG_NVM_BASE)] = 1'b1;
    mask[word_of(REG_BUS_RETRY)] = 1'b1;
    mask[word_of(REG_PWR_TIMEOUT)] = 1'b1;
    mask[word_of(REG_PWR_SETTLE)] = 1'b1;
    mask[word_of(REG_PWR_OFF)] = 1'b1;
    mask[word_of(REG_HEALTH_HW)] = 1'b1;
    mask[word_of(REG_HEALTH_STUCK)] = 1'b1;
    mask[word_of(REG_AGE_CTRL)] = 1'b1;
    mask[word_of(REG_RO_CTRL)] = 1'b1;
    mask[word_of(REG_RO_THRESH_LO)] = 1'b1;
    mask[word_of(REG_RO_THRESH_HI)] = 1'b1;
    mask[word_of(REG_RO_WINDOW_MIN)] = 1'b1;
    mask[word_of(REG_RO_WINDOW_MAX)] = 1'b1;
    return mask;
  endfunction

  // Words of every register in the map
  function automatic logic [MAP_WORDS-1:0] mapped_words();
    logic [MAP_WORDS-1:0] mask;
    mask = config_words();
    mask[word_of(REG_ID)] = 1'b1;
    mask[word_of(REG_STATUS)] = 1'b1;
    mask[word_of(REG_INTR_STATE)] = 1'b1;
    mask[word_of(REG_INTR_ENABLE)] = 1'b1;
    mask[word_of(REG_INTR_TEST)] = 1'b1;
    mask[word_of(REG_CMD)] = 1'b1;
    mask[word_of(REG_RESULT)] = 1'b1;
    mask[word_of(REG_ZEROIZE)] = 1'b1;
    mask[word_of(REG_DISCARDED)] = 1'b1;
    mask[word_of(REG_ALERT_CAUSE)] = 1'b1;
    mask[word_of(REG_ALERT_CLEAR)] = 1'b1;
    mask[word_of(REG_VAULT_STATUS)] = 1'b1;
    mask[word_of(REG_SLOT_POLICY)] = 1'b1;
    for (int unsigned word = 0; word < LABEL_WORDS; word++) begin
      mask[word_of(REG_LABEL0)+word] = 1'b1;
    end
    for (int unsigned word = 0; word < MEASURE_WORDS; word++) begin
      mask[word_of(REG_MEASURE0)+word] = 1'b1;
    end
    for (int unsigned word = 0; word < OUT_WORDS; word++) begin
      mask[word_of(REG_ATTEST_OUT0)+word] = 1'b1;
    end
    return mask;
  endfunction

  localparam logic [MAP_WORDS-1:0] CONFIG_WORDS = config_words();
  localparam logic [MAP_WORDS-1:0] MAPPED_WORDS = mapped_words();

  // Address decode, registered in every cycle
  logic [MAP_WORDS-1:0] word_sel;
  logic refused;
  logic [MAP_WORDS-1:0] word_sel_r;
  logic refused_r;

  // Access phase registers
  logic ready_r;
  logic write_r;
  logic push_r;
  logic config_write_r;
  logic decode_error_r;
  logic result_read_r;
  logic [31:0] prdata_r;

  // Register state
  logic [NUM_INTR-1:0] intr_state_r;
  logic [NUM_INTR-1:0] intr_state_nxt;
  logic [NUM_INTR-1:0] intr_enable_r;
  logic [31:6] nvm_base_r;
  logic [3:0] bus_retry_r;
  logic [15:0] pwr_timeout_r;
  logic [15:0] pwr_settle_r;
  logic [15:0] pwr_off_r;
  logic [12:0] health_min_r;
  logic [12:0] health_max_r;
  logic [7:0] health_stuck_r;
  logic age_enable_r;
  logic [15:0] age_dwell_r;
  logic ro_source_r;
  logic [RO_GATE_W-1:0] ro_gate_r;
  logic [RO_CLASS0_W-1:0] ro_class0_max_r;
  logic [RO_THRESH_W-1:0] ro_t1_r;
  logic [RO_THRESH_W-1:0] ro_t2_r;
  logic [RO_THRESH_W-1:0] ro_t3_r;
  logic [RO_WINDOW_W-1:0] ro_window_min_r;
  logic [RO_WINDOW_W-1:0] ro_window_max_r;
  logic [LABEL_W-1:0] label_r;
  logic zeroize_active_r;

  // Access checks and data
  logic access;
  logic sample;
  logic err_opcode;
  logic [RO_GATE_W-1:0] gate_written;
  logic err_gate;
  logic decode_error;
  logic push_refused;
  logic err_busy;
  logic error;
  logic write_ok;
  command_t push_cmd;
  logic [MAP_WORDS-1:0][31:0] word_value;
  logic [31:0] read_value;
  logic [31:0] keep_bits;
  logic [31:0] write_bits;
  logic [NUM_INTR-1:0] intr_set;
  logic [NUM_INTR-1:0] intr_clear;

  assign access = i_psel && i_penable;
  assign sample = access && !ready_r;

  // Decode the word select, the map check and the strobe check
  always_comb begin
    word_sel = '0;
    if (i_paddr[11:2] < 10'(MAP_WORDS)) begin
      word_sel[i_paddr[2+:MAP_INDEX_W]] = 1'b1;
    end
    refused = !(|(word_sel & MAPPED_WORDS)) || !i_pprot[0] ||
        (i_pwrite && (word_sel[word_of(REG_CMD)] || word_sel[word_of(REG_ZEROIZE)]) &&
         (i_pstrb != 4'hf));
  end

  // Register the decode in every cycle, reset included, so that it is ready in the first
  // access cycle. A setup phase can fall in the last cycle of the reset, and APB holds the
  // address, direction, strobes and protection from the setup phase to ready, so the
  // registered decode always belongs to the transfer on the port.
  always_ff @(posedge i_clk) begin
    word_sel_r <= word_sel;
    refused_r  <= refused;
  end

  // Command fields of a push
  always_comb begin
    push_cmd        = '0;
    push_cmd.opcode = opcode_e'(i_pwdata[3:0]);
    push_cmd.slot   = i_pwdata[6:4];
    push_cmd.parent = i_pwdata[11:8];
    push_cmd.policy = i_pwdata[15:12];
    push_cmd.label  = label_r;
  end

  // Check the write data of the access
  always_comb begin
    err_opcode = i_pwrite && word_sel_r[word_of(REG_CMD)] &&
        (!(opcode_e'(i_pwdata[3:0]) inside {[OP_ENROLL : OP_MEASURE]}) ||
         ((opcode_e'(i_pwdata[3:0]) == OP_DERIVE) && (i_pwdata[11:8] > PARENT_ROOT)));

    // Gate field as the write would leave it
    gate_written = i_pstrb[1] ? i_pwdata[8+:RO_GATE_W] : ro_gate_r;
    err_gate = i_pwrite && word_sel_r[word_of(REG_RO_CTRL)] &&
        ((gate_written < RO_GATE_W'(RO_GATE_MIN)) || (gate_written > RO_GATE_W'(RO_GATE_MAX)));

    decode_error = refused_r || err_opcode || err_gate;
  end

  // Register the access in its first access cycle. APB holds the address, control and
  // write data until ready, so only the ready cycle's state is left to combine below,
  // and no port input reaches a port output.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r        <= 1'b0;
      write_r        <= 1'b0;
      push_r         <= 1'b0;
      config_write_r <= 1'b0;
      decode_error_r <= 1'b0;
      result_read_r  <= 1'b0;
      prdata_r       <= '0;
    end else begin
      ready_r  <= sample;
      prdata_r <= '0;
      if (sample) begin
        write_r <= i_pwrite;
        push_r <= i_pwrite && word_sel_r[word_of(REG_CMD)];
        config_write_r <= i_pwrite && (|(word_sel_r & CONFIG_WORDS));
        decode_error_r <= decode_error;
        result_read_r <= !i_pwrite && !refused_r && word_sel_r[word_of(REG_RESULT)] && !i_res_empty;
        if (!i_pwrite && !refused_r) begin
          prdata_r <= read_value;
        end
      end
    end
  end

  // Ready in the second access cycle. Reset gates it directly, so that no access
  // completes in a cycle with reset asserted.
  assign o_pready = ready_r && i_rst_n;

  // Errors of the ready cycle
  always_comb begin
    push_refused = push_r && (i_cmd_full || i_zeroize_active || i_fatal);
    err_busy = config_write_r && i_running;
    error = decode_error_r || push_refused || err_busy;
    write_ok = o_pready && write_r && !error;
  end

  assign o_pslverr = o_pready && error;
  assign o_cmd_push = write_ok && push_r;
  assign o_cmd = push_cmd;
  assign o_res_pop = o_pready && result_read_r;
  assign o_zeroize_req = write_ok && word_sel_r[word_of(
      REG_ZEROIZE
  )] && i_pwdata[0] && !i_zeroize_active;
  assign o_recov_clear = (write_ok && word_sel_r[word_of(
      REG_ALERT_CLEAR
  )] && i_pstrb[0]) ? i_pwdata[NUM_RECOV-1:0] : '0;

  // Interrupt state, where a set event wins over a clear in the same cycle
  always_comb begin
    intr_set = '0;
    intr_set[INTR_RESULT] = i_res_push;
    intr_set[INTR_ZEROIZE_DONE] = zeroize_active_r && !i_zeroize_active;
    intr_set[INTR_ALERT] = i_recov_new;
    intr_clear = '0;
    if (write_ok && i_pstrb[0]) begin
      if (word_sel_r[word_of(REG_INTR_TEST)]) begin
        intr_set = intr_set | i_pwdata[NUM_INTR-1:0];
      end
      if (word_sel_r[word_of(REG_INTR_STATE)]) begin
        intr_clear = i_pwdata[NUM_INTR-1:0];
      end
    end
    intr_state_nxt = (intr_state_r & ~intr_clear) | intr_set;
  end

  // Byte strobes as bit masks: the bits a write keeps and the bits it sets
  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      keep_bits[8*lane+:8] = {8{!i_pstrb[lane]}};
    end
    write_bits = i_pwdata & ~keep_bits;
  end

  // Register writes. Each register merges the write with its own value under its own
  // word select, so the write data never pass through the read mux.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      intr_state_r     <= '0;
      intr_enable_r    <= '0;
      nvm_base_r       <= '0;
      bus_retry_r      <= BUS_RETRY_RESET;
      pwr_timeout_r    <= PWR_TIMEOUT_RESET;
      pwr_settle_r     <= PWR_SETTLE_RESET;
      pwr_off_r        <= PWR_OFF_RESET;
      health_min_r     <= HEALTH_HW_MIN_RESET;
      health_max_r     <= HEALTH_HW_MAX_RESET;
      health_stuck_r   <= HEALTH_STUCK_RESET;
      age_enable_r     <= AGE_ENABLE_RESET;
      age_dwell_r      <= AGE_DWELL_RESET;
      ro_source_r      <= RO_SOURCE_RESET;
      ro_gate_r        <= RO_GATE_RESET;
      ro_class0_max_r  <= RO_CLASS0_MAX_RESET;
      ro_t1_r          <= RO_T1_RESET;
      ro_t2_r          <= RO_T2_RESET;
      ro_t3_r          <= RO_T3_RESET;
      ro_window_min_r  <= RO_WINDOW_MIN_RESET;
      ro_window_max_r  <= RO_WINDOW_MAX_RESET;
      label_r          <= '0;
      zeroize_active_r <= 1'b0;
    end else begin
      intr_state_r     <= intr_state_nxt;
      zeroize_active_r <= i_zeroize_active;
      if (write_ok) begin
        if (word_sel_r[word_of(REG_INTR_ENABLE)]) begin
          intr_enable_r <= (intr_enable_r & keep_bits[NUM_INTR-1:0]) | write_bits[NUM_INTR-1:0];
        end
        if (word_sel_r[word_of(REG_NVM_BASE)]) begin
          nvm_base_r <= (nvm_base_r & keep_bits[31:6]) | write_bits[31:6];
        end
        if (word_sel_r[word_of(REG_BUS_RETRY)]) begin
          bus_retry_r <= (bus_retry_r & keep_bits[3:0]) | write_bits[3:0];
        end
        if (word_sel_r[word_of(REG_PWR_TIMEOUT)]) begin
          pwr_timeout_r <= (pwr_timeout_r & keep_bits[15:0]) | write_bits[15:0];
        end
        if (word_sel_r[word_of(REG_PWR_SETTLE)]) begin
          pwr_settle_r <= (pwr_settle_r & keep_bits[15:0]) | write_bits[15:0];
        end
        if (word_sel_r[word_of(REG_PWR_OFF)]) begin
          pwr_off_r <= (pwr_off_r & keep_bits[15:0]) | write_bits[15:0];
        end
        if (word_sel_r[word_of(REG_HEALTH_HW)]) begin
          health_min_r <= (health_min_r & keep_bits[12:0]) | write_bits[12:0];
          health_max_r <= (health_max_r & keep_bits[28:16]) | write_bits[28:16];
        end
        if (word_sel_r[word_of(REG_HEALTH_STUCK)]) begin
          health_stuck_r <= (health_stuck_r & keep_bits[7:0]) | write_bits[7:0];
        end
        if (word_sel_r[word_of(REG_AGE_CTRL)]) begin
          age_enable_r <= (age_enable_r & keep_bits[0]) | write_bits[0];
          age_dwell_r  <= (age_dwell_r & keep_bits[31:16]) | write_bits[31:16];
        end
        if (word_sel_r[word_of(REG_RO_CTRL)]) begin
          ro_source_r <= (ro_source_r & keep_bits[0]) | write_bits[0];
          ro_gate_r <= (ro_gate_r & keep_bits[8+:RO_GATE_W]) | write_bits[8+:RO_GATE_W];
          ro_class0_max_r <= (ro_class0_max_r & keep_bits[16+:RO_CLASS0_W]) |
              write_bits[16+:RO_CLASS0_W];
        end
        if (word_sel_r[word_of(REG_RO_THRESH_LO)]) begin
          ro_t1_r <= (ro_t1_r & keep_bits[0+:RO_THRESH_W]) | write_bits[0+:RO_THRESH_W];
          ro_t2_r <= (ro_t2_r & keep_bits[16+:RO_THRESH_W]) | write_bits[16+:RO_THRESH_W];
        end
        if (word_sel_r[word_of(REG_RO_THRESH_HI)]) begin
          ro_t3_r <= (ro_t3_r & keep_bits[0+:RO_THRESH_W]) | write_bits[0+:RO_THRESH_W];
        end
        if (word_sel_r[word_of(REG_RO_WINDOW_MIN)]) begin
          ro_window_min_r <= (ro_window_min_r & keep_bits[0+:RO_WINDOW_W]) |
              write_bits[0+:RO_WINDOW_W];
        end
        if (word_sel_r[word_of(REG_RO_WINDOW_MAX)]) begin
          ro_window_max_r <= (ro_window_max_r & keep_bits[0+:RO_WINDOW_W]) |
              write_bits[0+:RO_WINDOW_W];
        end
        for (int unsigned word = 0; word < LABEL_WORDS; word++) begin
          if (word_sel_r[word_of(REG_LABEL0)+word]) begin
            label_r[32*word+:32] <= (label_r[32*word+:32] & keep_bits) | write_bits;
          end
        end
      end
    end
  end

  // Read value of every word, zero where nothing is mapped
  always_comb begin
    word_value = '0;
    word_value[word_of(REG_ID)] = ID_VALUE;
    word_value[word_of(REG_STATUS)][0] = i_running;
    word_value[word_of(REG_STATUS)][3:1] = i_cmd_count;
    word_value[word_of(REG_STATUS)][6:4] = i_res_count;
    word_value[word_of(REG_STATUS)][7] = i_root_valid;
    word_value[word_of(REG_STATUS)][8] = i_locked;
    word_value[word_of(REG_STATUS)][9] = i_zeroize_active;
    word_value[word_of(REG_STATUS)][10] = i_wipe_busy;
    word_value[word_of(REG_STATUS)][11] = i_fatal;
    word_value[word_of(REG_INTR_STATE)][NUM_INTR-1:0] = intr_state_r;
    word_value[word_of(REG_INTR_ENABLE)][NUM_INTR-1:0] = intr_enable_r;
    if (!i_res_empty) begin
      word_value[word_of(REG_RESULT)][7:0]  = i_res_head.status;
      word_value[word_of(REG_RESULT)][11:8] = i_res_head.opcode;
      word_value[word_of(REG_RESULT)][31]   = 1'b1;
    end
    word_value[word_of(REG_DISCARDED)][2:0] = i_discarded;
    word_value[word_of(REG_NVM_BASE)][31:6] = nvm_base_r;
    word_value[word_of(REG_BUS_RETRY)][3:0] = bus_retry_r;
    word_value[word_of(REG_PWR_TIMEOUT)][15:0] = pwr_timeout_r;
    word_value[word_of(REG_PWR_SETTLE)][15:0] = pwr_settle_r;
    word_value[word_of(REG_PWR_OFF)][15:0] = pwr_off_r;
    word_value[word_of(REG_HEALTH_HW)][12:0] = health_min_r;
    word_value[word_of(REG_HEALTH_HW)][28:16] = health_max_r;
    word_value[word_of(REG_HEALTH_STUCK)][7:0] = health_stuck_r;
    word_value[word_of(REG_AGE_CTRL)][0] = age_enable_r;
    word_value[word_of(REG_AGE_CTRL)][31:16] = age_dwell_r;
    word_value[word_of(REG_RO_CTRL)][0] = ro_source_r;
    word_value[word_of(REG_RO_CTRL)][8+:RO_GATE_W] = ro_gate_r;
    word_value[word_of(REG_RO_CTRL)][16+:RO_CLASS0_W] = ro_class0_max_r;
    word_value[word_of(REG_RO_THRESH_LO)][0+:RO_THRESH_W] = ro_t1_r;
    word_value[word_of(REG_RO_THRESH_LO)][16+:RO_THRESH_W] = ro_t2_r;
    word_value[word_of(REG_RO_THRESH_HI)][0+:RO_THRESH_W] = ro_t3_r;
    word_value[word_of(REG_RO_WINDOW_MIN)][0+:RO_WINDOW_W] = ro_window_min_r;
    word_value[word_of(REG_RO_WINDOW_MAX)][0+:RO_WINDOW_W] = ro_window_max_r;
    word_value[word_of(REG_ALERT_CAUSE)][NUM_RECOV-1:0] = i_recov_cause;
    word_value[word_of(REG_ALERT_CAUSE)][16+:NUM_FATAL] = i_fatal_cause;
    word_value[word_of(REG_VAULT_STATUS)][7:0] = i_slot_valid;
    word_value[word_of(REG_VAULT_STATUS)][15:8] = i_slot_locked;
    word_value[word_of(REG_VAULT_STATUS)][16] = i_root_valid;
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      word_value[word_of(REG_SLOT_POLICY)][POLICY_W*slot+:POLICY_W] = i_slot_policy[slot];
    end
    for (int unsigned word = 0; word < LABEL_WORDS; word++) begin
      word_value[word_of(REG_LABEL0)+word] = label_r[32*word+:32];
    end
    for (int unsigned word = 0; word < MEASURE_WORDS; word++) begin
      word_value[word_of(REG_MEASURE0)+word] = i_measure[32*word+:32];
    end

    // Word 0 holds the most significant word of the first value
    for (int unsigned word = 0; word < OUT_WORDS; word++) begin
      word_value[word_of(REG_ATTEST_OUT0)+word] = i_attest_out[32*(OUT_WORDS-1-word)+:32];
    end
  end

  // Read mux, an AND-OR tree under the one-hot word select
  always_comb begin
    read_value = '0;
    for (int unsigned word = 0; word < MAP_WORDS; word++) begin
      read_value = read_value | (word_value[word] & {32{word_sel_r[word]}});
    end
  end

  // Read data only with ready
  assign o_prdata = i_rst_n ? prdata_r : '0;

  // Configuration and interrupt outputs
  always_comb begin
    o_cfg               = '0;
    o_cfg.nvm_base      = nvm_base_r;
    o_cfg.bus_retry     = bus_retry_r;
    o_cfg.pwr_timeout   = pwr_timeout_r;
    o_cfg.pwr_settle    = pwr_settle_r;
    o_cfg.pwr_off       = pwr_off_r;
    o_cfg.health_hw_min = health_min_r;
    o_cfg.health_hw_max = health_max_r;
    o_cfg.health_stuck  = health_stuck_r;
    o_cfg.age_enable    = age_enable_r;
    o_cfg.age_dwell     = age_dwell_r;
    o_cfg.ro_source     = ro_source_r;
    o_cfg.ro_gate       = ro_gate_r;
    o_cfg.ro_class0_max = ro_class0_max_r;
    o_cfg.ro_t1         = ro_t1_r;
    o_cfg.ro_t2         = ro_t2_r;
    o_cfg.ro_t3         = ro_t3_r;
    o_cfg.ro_window_min = ro_window_min_r;
    o_cfg.ro_window_max = ro_window_max_r;
  end

  assign o_irq = |(intr_state_r & intr_enable_r);
  assign o_zeroize_settling = zeroize_active_r;

`ifndef SYNTHESIS
  // Antecedents that span an edge also check the reset, because a reset held low for one
  // edge only has risen again before the assertions run at that edge

  // An access phase follows every setup phase
  a_apb_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_psel && !i_penable |=> i_psel && i_penable);

  // Control, address and data hold while the access waits
  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && access && !o_pready |=> i_psel && i_penable && $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pprot
  ) && (!i_pwrite || ($stable(
      i_pwdata
  ) && $stable(
      i_pstrb
  ))));

  // Every access cycle carries the transfer of the cycle before it, whose decode it uses
  a_apb_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |-> $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pprot
  ) && (!i_pwrite || $stable(
      i_pstrb
  )));

  // The registered decode is that of the access on the port
  a_decode_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      access |-> (word_sel_r == word_sel) && (refused_r == refused));

  // Ready lasts one cycle, and an error only comes with ready
  a_ready_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_pready |=> !o_pready);
  a_error_with_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);

  // Read data only in the ready cycle of a read
  a_prdata_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_pready && !write_r) |-> (o_prdata == '0));

  // A popped result is the one the read returned
  a_pop_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_res_pop |-> !i_res_empty && o_prdata[31]);

  // A refused push never reaches the queue
  a_push_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_push |-> !i_cmd_full);

  // Configuration holds while a command runs, so every readout of it sees the same values
  a_config_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_running |=> !i_running || (o_cfg == $past(
      o_cfg
  )));

  // The gate exponent never leaves its range
  a_gate_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ro_gate_r >= RO_GATE_W'(RO_GATE_MIN)) && (ro_gate_r <= RO_GATE_W'(RO_GATE_MAX)));

  // A refused access has no side effect
  a_refused_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pslverr |-> !o_cmd_push && !o_res_pop && !o_zeroize_req && (o_recov_clear == '0));
`endif

endmodule
