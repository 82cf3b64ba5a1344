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
  localparam logic [11:0] LABEL_LAST = REG_LABEL0 + 12'(4 * (LABEL_WORDS - 1));
  localparam int unsigned MEASURE_WORDS = MEASURE_W / 32;
  localparam int unsigned OUT_WORDS = OUT_W / 32;
  localparam logic [11:0] MEASURE_LAST = REG_MEASURE0 + 12'(4 * (MEASURE_WORDS - 1));
  localparam logic [11:0] ATTEST_OUT_LAST = REG_ATTEST_OUT0 + 12'(4 * (OUT_WORDS - 1));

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

  // Access decode
  logic [11:0] addr;
  logic access;
  logic sample;
  logic mapped;
  logic is_config;
  logic is_label;
  logic [2:0] label_index;
  logic is_measure;
  logic [2:0] measure_index;
  logic is_attest_out;
  logic [3:0] attest_out_index;
  logic err_strobe;
  logic err_opcode;
  logic [RO_GATE_W-1:0] gate_written;
  logic err_gate;
  logic decode_error;
  logic push_refused;
  logic err_busy;
  logic error;
  logic write_ok;
  command_t push_cmd;
  logic [31:0] read_value;
  logic [31:0] keep_bits;
  logic [31:0] write_bits;
  logic [NUM_INTR-1:0] intr_set;
  logic [NUM_INTR-1:0] intr_clear;

  assign addr   = {i_paddr[11:2], 2'b00};
  assign access = i_psel && i_penable;
  assign sample = access && !ready_r;

  always_comb begin
    is_label = (addr >= REG_LABEL0) && (addr <= LABEL_LAST);
    label_index = 3'((addr - REG_LABEL0) >> 2);
    is_measure = (addr >= REG_MEASURE0) && (addr <= MEASURE_LAST);
    measure_index = 3'((addr - REG_MEASURE0) >> 2);
    is_attest_out = (addr >= REG_ATTEST_OUT0) && (addr <= ATTEST_OUT_LAST);
    attest_out_index = 4'((addr - REG_ATTEST_OUT0) >> 2);
    is_config   = addr inside {REG_NVM_BASE, REG_BUS_RETRY, REG_PWR_TIMEOUT, REG_PWR_SETTLE,
                               REG_PWR_OFF, REG_HEALTH_HW, REG_HEALTH_STUCK, REG_AGE_CTRL,
                               REG_RO_CTRL, REG_RO_THRESH_LO, REG_RO_THRESH_HI,
                               REG_RO_WINDOW_MIN, REG_RO_WINDOW_MAX};
    mapped      = is_label || is_measure || is_attest_out || is_config ||
        (addr inside {REG_ID, REG_STATUS, REG_INTR_STATE, REG_INTR_ENABLE, REG_INTR_TEST,
        REG_CMD, REG_RESULT, REG_ZEROIZE, REG_DISCARDED, REG_ALERT_CAUSE, REG_ALERT_CLEAR,
        REG_VAULT_STATUS, REG_SLOT_POLICY});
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

  // Errors decided by the access alone
  always_comb begin
    err_strobe = i_pwrite && (addr inside {REG_CMD, REG_ZEROIZE}) && (i_pstrb != 4'hf);
    err_opcode = i_pwrite && (addr == REG_CMD) &&
        (!(opcode_e'(i_pwdata[3:0]) inside {[OP_ENROLL : OP_MEASURE]}) ||
         ((opcode_e'(i_pwdata[3:0]) == OP_DERIVE) && (i_pwdata[11:8] > PARENT_ROOT)));

    // Gate field as the write would leave it
    gate_written = i_pstrb[1] ? i_pwdata[8+:RO_GATE_W] : ro_gate_r;
    err_gate = i_pwrite && (addr == REG_RO_CTRL) &&
        ((gate_written < RO_GATE_W'(RO_GATE_MIN)) || (gate_written > RO_GATE_W'(RO_GATE_MAX)));

    decode_error = !mapped || !i_pprot[0] || err_strobe || err_opcode || err_gate;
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
        write_r        <= i_pwrite;
        push_r         <= i_pwrite && (addr == REG_CMD);
        config_write_r <= i_pwrite && is_config;
        decode_error_r <= decode_error;
        result_read_r  <= !i_pwrite && !decode_error && (addr == REG_RESULT) && !i_res_empty;
        if (!i_pwrite && !decode_error) begin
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
  assign o_zeroize_req = write_ok && (addr == REG_ZEROIZE) && i_pwdata[0] && !i_zeroize_active;
  assign o_recov_clear = (write_ok && (addr == REG_ALERT_CLEAR) && i_pstrb[0]) ?
      i_pwdata[NUM_RECOV-1:0] : '0;

  // Interrupt state, where a set event wins over a clear in the same cycle
  always_comb begin
    intr_set = '0;
    intr_set[INTR_RESULT] = i_res_push;
    intr_set[INTR_ZEROIZE_DONE] = zeroize_active_r && !i_zeroize_active;
    intr_set[INTR_ALERT] = i_recov_new;
    intr_clear = '0;
    if (write_ok && i_pstrb[0]) begin
      if (addr == REG_INTR_TEST) begin
        intr_set = intr_set | i_pwdata[NUM_INTR-1:0];
      end
      if (addr == REG_INTR_STATE) begin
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
  // address decode, so the write data never pass through the read mux.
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
        if (addr == REG_INTR_ENABLE) begin
          intr_enable_r <= (intr_enable_r & keep_bits[NUM_INTR-1:0]) | write_bits[NUM_INTR-1:0];
        end
        if (addr == REG_NVM_BASE) begin
          nvm_base_r <= (nvm_base_r & keep_bits[31:6]) | write_bits[31:6];
        end
        if (addr == REG_BUS_RETRY) begin
          bus_retry_r <= (bus_retry_r & keep_bits[3:0]) | write_bits[3:0];
        end
        if (addr == REG_PWR_TIMEOUT) begin
          pwr_timeout_r <= (pwr_timeout_r & keep_bits[15:0]) | write_bits[15:0];
        end
        if (addr == REG_PWR_SETTLE) begin
          pwr_settle_r <= (pwr_settle_r & keep_bits[15:0]) | write_bits[15:0];
        end
        if (addr == REG_PWR_OFF) begin
          pwr_off_r <= (pwr_off_r & keep_bits[15:0]) | write_bits[15:0];
        end
        if (addr == REG_HEALTH_HW) begin
          health_min_r <= (health_min_r & keep_bits[12:0]) | write_bits[12:0];
          health_max_r <= (health_max_r & keep_bits[28:16]) | write_bits[28:16];
        end
        if (addr == REG_HEALTH_STUCK) begin
          health_stuck_r <= (health_stuck_r & keep_bits[7:0]) | write_bits[7:0];
        end
        if (addr == REG_AGE_CTRL) begin
          age_enable_r <= (age_enable_r & keep_bits[0]) | write_bits[0];
          age_dwell_r  <= (age_dwell_r & keep_bits[31:16]) | write_bits[31:16];
        end
        if (addr == REG_RO_CTRL) begin
          ro_source_r <= (ro_source_r & keep_bits[0]) | write_bits[0];
          ro_gate_r <= (ro_gate_r & keep_bits[8+:RO_GATE_W]) | write_bits[8+:RO_GATE_W];
          ro_class0_max_r <= (ro_class0_max_r & keep_bits[16+:RO_CLASS0_W]) |
              write_bits[16+:RO_CLASS0_W];
        end
        if (addr == REG_RO_THRESH_LO) begin
          ro_t1_r <= (ro_t1_r & keep_bits[0+:RO_THRESH_W]) | write_bits[0+:RO_THRESH_W];
          ro_t2_r <= (ro_t2_r & keep_bits[16+:RO_THRESH_W]) | write_bits[16+:RO_THRESH_W];
        end
        if (addr == REG_RO_THRESH_HI) begin
          ro_t3_r <= (ro_t3_r & keep_bits[0+:RO_THRESH_W]) | write_bits[0+:RO_THRESH_W];
        end
        if (addr == REG_RO_WINDOW_MIN) begin
          ro_window_min_r <= (ro_window_min_r & keep_bits[0+:RO_WINDOW_W]) |
              write_bits[0+:RO_WINDOW_W];
        end
        if (addr == REG_RO_WINDOW_MAX) begin
          ro_window_max_r <= (ro_window_max_r & keep_bits[0+:RO_WINDOW_W]) |
              write_bits[0+:RO_WINDOW_W];
        end
        for (int unsigned word = 0; word < LABEL_WORDS; word++) begin
          if (is_label && (label_index == 3'(word))) begin
            label_r[32*word+:32] <= (label_r[32*word+:32] & keep_bits) | write_bits;
          end
        end
      end
    end
  end

  // Read mux
  always_comb begin
    read_value = '0;
    if (is_label) begin
      read_value = label_r[{label_index, 5'b0}+:32];
    end else if (is_measure) begin
      read_value = i_measure[{measure_index, 5'b0}+:32];
    end else if (is_attest_out) begin
      // Word 0 holds the most significant word of the first value
      read_value = i_attest_out[{~attest_out_index, 5'b0}+:32];
    end else begin
      case (addr)
        REG_ID:            read_value = ID_VALUE;
        REG_STATUS: begin
          read_value[0]   = i_running;
          read_value[3:1] = i_cmd_count;
          read_value[6:4] = i_res_count;
          read_value[7]   = i_root_valid;
          read_value[8]   = i_locked;
          read_value[9]   = i_zeroize_active;
          read_value[10]  = i_wipe_busy;
          read_value[11]  = i_fatal;
        end
        REG_INTR_STATE:    read_value[NUM_INTR-1:0] = intr_state_r;
        REG_INTR_ENABLE:   read_value[NUM_INTR-1:0] = intr_enable_r;
        REG_RESULT: begin
          if (!i_res_empty) begin
            read_value[7:0]  = i_res_head.status;
            read_value[11:8] = i_res_head.opcode;
            read_value[31]   = 1'b1;
          end
        end
        REG_DISCARDED:     read_value[2:0] = i_discarded;
        REG_NVM_BASE:      read_value[31:6] = nvm_base_r;
        REG_BUS_RETRY:     read_value[3:0] = bus_retry_r;
        REG_PWR_TIMEOUT:   read_value[15:0] = pwr_timeout_r;
        REG_PWR_SETTLE:    read_value[15:0] = pwr_settle_r;
        REG_PWR_OFF:       read_value[15:0] = pwr_off_r;
        REG_HEALTH_HW: begin
          read_value[12:0]  = health_min_r;
          read_value[28:16] = health_max_r;
        end
        REG_HEALTH_STUCK:  read_value[7:0] = health_stuck_r;
        REG_AGE_CTRL: begin
          read_value[0]     = age_enable_r;
          read_value[31:16] = age_dwell_r;
        end
        REG_RO_CTRL: begin
          read_value[0]               = ro_source_r;
          read_value[8+:RO_GATE_W]    = ro_gate_r;
          read_value[16+:RO_CLASS0_W] = ro_class0_max_r;
        end
        REG_RO_THRESH_LO: begin
          read_value[0+:RO_THRESH_W]  = ro_t1_r;
          read_value[16+:RO_THRESH_W] = ro_t2_r;
        end
        REG_RO_THRESH_HI:  read_value[0+:RO_THRESH_W] = ro_t3_r;
        REG_RO_WINDOW_MIN: read_value[0+:RO_WINDOW_W] = ro_window_min_r;
        REG_RO_WINDOW_MAX: read_value[0+:RO_WINDOW_W] = ro_window_max_r;
        REG_ALERT_CAUSE: begin
          read_value[NUM_RECOV-1:0] = i_recov_cause;
          read_value[16+:NUM_FATAL] = i_fatal_cause;
        end
        REG_VAULT_STATUS: begin
          read_value[7:0]  = i_slot_valid;
          read_value[15:8] = i_slot_locked;
          read_value[16]   = i_root_valid;
        end
        REG_SLOT_POLICY: begin
          for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
            read_value[POLICY_W*slot+:POLICY_W] = i_slot_policy[slot];
          end
        end
        default:           read_value = '0;
      endcase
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
