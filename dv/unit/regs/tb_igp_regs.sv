// Register front end testbench

module tb_igp_regs;
  import igp_pkg::*;
  import igp_dispatch_pkg::WINDOW_STAGES;
  import igp_dispatch_pkg::STAGE_PASS1;
  import igp_dispatch_pkg::STAGE_GMD1;
  import igp_dispatch_pkg::STAGE_PASS2;
  import igp_dispatch_pkg::STAGE_GMD2;
  import igp_dispatch_pkg::STAGE_KDF;
  import igp_dispatch_pkg::STAGE_HMAC;
  import igp_dispatch_pkg::STAGE_CHECK;

  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned POLL_LIMIT = 20000;
  localparam int unsigned WIPE_CYCLES = 40;
  localparam int unsigned FULL_WIPE_CYCLES = 520;

  // The window count holds 0 to WINDOW_CYCLES
  localparam int unsigned COUNT_W = $clog2(WINDOW_CYCLES + 1);

  // Rows of the response wipe, as given by the design guide
  localparam int unsigned RESPONSE_ROW0 = 148;
  localparam int unsigned ENROLL_RESPONSE_LAST = 255;
  localparam int unsigned RECON_RESPONSE_LAST = 241;

  // Register map and reset values as given by the interface specification
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_STATUS = 12'h004;
  localparam logic [11:0] A_INTR_STATE = 12'h008;
  localparam logic [11:0] A_INTR_ENABLE = 12'h00C;
  localparam logic [11:0] A_INTR_TEST = 12'h010;
  localparam logic [11:0] A_CMD = 12'h014;
  localparam logic [11:0] A_RESULT = 12'h018;
  localparam logic [11:0] A_ZEROIZE = 12'h01C;
  localparam logic [11:0] A_DISCARDED = 12'h020;
  localparam logic [11:0] A_NVM_BASE = 12'h024;
  localparam logic [11:0] A_BUS_RETRY = 12'h028;
  localparam logic [11:0] A_PWR_TIMEOUT = 12'h02C;
  localparam logic [11:0] A_PWR_SETTLE = 12'h030;
  localparam logic [11:0] A_PWR_OFF = 12'h034;
  localparam logic [11:0] A_HEALTH_HW = 12'h038;
  localparam logic [11:0] A_HEALTH_STUCK = 12'h03C;
  localparam logic [11:0] A_ALERT_CAUSE = 12'h040;
  localparam logic [11:0] A_ALERT_CLEAR = 12'h044;
  localparam logic [11:0] A_VAULT_STATUS = 12'h048;
  localparam logic [11:0] A_SLOT_POLICY = 12'h04C;
  localparam logic [11:0] A_AGE_CTRL = 12'h050;
  localparam logic [11:0] A_LABEL0 = 12'h060;
  localparam logic [11:0] A_RO_CTRL = 12'h080;
  localparam logic [11:0] A_RO_THRESH_LO = 12'h084;
  localparam logic [11:0] A_RO_THRESH_HI = 12'h088;
  localparam logic [11:0] A_RO_WINDOW_MIN = 12'h08C;
  localparam logic [11:0] A_RO_WINDOW_MAX = 12'h090;
  localparam logic [11:0] A_MEASURE0 = 12'h0A0;
  localparam logic [11:0] A_ATTEST_OUT0 = 12'h0C0;
  localparam int unsigned MEASURE_WORDS = 8;
  localparam int unsigned ATTEST_OUT_WORDS = 16;

  // Bits of the RO registers that hold a field: [0] source, [11:8] gate, [28:16] class0_max;
  // [15:0] T1, [31:16] T2; [15:0] T3; [19:0] window
  localparam logic [31:0] RO_CTRL_BITS = 32'h1FFF_0F01;
  localparam logic [31:0] RO_THRESH_LO_BITS = 32'hFFFF_FFFF;
  localparam logic [31:0] RO_THRESH_HI_BITS = 32'h0000_FFFF;
  localparam logic [31:0] RO_WINDOW_BITS = 32'h000F_FFFF;
  localparam logic [31:0] RO_CTRL_DEFAULT = 32'h012C_0C00;
  localparam logic [31:0] RO_CTRL_SOURCE_RO = 32'h012C_0C01;

  localparam int unsigned NUM_REGS = 34;
  localparam logic [11:0] RESET_ADDR[NUM_REGS] = '{
      12'h000,
      12'h004,
      12'h008,
      12'h00C,
      12'h010,
      12'h014,
      12'h018,
      12'h01C,
      12'h020,
      12'h024,
      12'h028,
      12'h02C,
      12'h030,
      12'h034,
      12'h038,
      12'h03C,
      12'h040,
      12'h044,
      12'h048,
      12'h04C,
      12'h050,
      12'h060,
      12'h064,
      12'h068,
      12'h06C,
      12'h070,
      12'h074,
      12'h078,
      12'h07C,
      12'h080,
      12'h084,
      12'h088,
      12'h08C,
      12'h090
  };
  localparam logic [31:0] RESET_VALUE[NUM_REGS] = '{
      32'h49475001,
      32'h00000400,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'd3,
      32'd1000,
      32'd64,
      32'd256,
      32'h06BC0504,
      32'd1,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h00000001,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h012C0C00,
      32'h012D007B,
      32'h000002AC,
      32'h00010000,
      32'h00080000
  };

  // Command words: [3:0] opcode, [6:4] slot, [11:8] parent, [15:12] policy
  localparam logic [3:0] C_ENROLL = 4'd1;
  localparam logic [3:0] C_RECONSTRUCT = 4'd2;
  localparam logic [3:0] C_DERIVE = 4'd3;
  localparam logic [3:0] C_LOCK = 4'd4;
  localparam logic [3:0] C_ATTEST_KEY = 4'd5;
  localparam logic [3:0] C_ATTEST_SIGN = 4'd6;
  localparam logic [3:0] C_MEASURE = 4'd7;
  localparam logic [7:0] R_OK = 8'h00;
  localparam logic [7:0] R_ERR_POWER = 8'h01;
  localparam logic [7:0] R_ERR_HEALTH = 8'h02;
  localparam logic [7:0] R_ERR_BUS = 8'h03;
  localparam logic [7:0] R_ERR_HEADER = 8'h04;
  localparam logic [7:0] R_ERR_DECODE = 8'h05;
  localparam logic [7:0] R_ERR_TAG = 8'h06;
  localparam logic [7:0] R_ERR_NO_ROOT = 8'h07;
  localparam logic [7:0] R_ERR_SLOT_LOCKED = 8'h08;
  localparam logic [7:0] R_ERR_PARENT = 8'h09;
  localparam logic [7:0] R_ERR_LOCKED = 8'h0A;
  localparam logic [7:0] R_ERR_FAULT = 8'h0B;
  localparam logic [7:0] R_ERR_RETRY = 8'h0C;

  // Unit status codes outside the unit's set: one upset of UNIT_OK, all zeros and all ones,
  // and codes of other units
  localparam unit_status_e FAULT_CODES[3] = '{
      unit_status_e'(4'b0100),
      unit_status_e'(4'b0000),
      unit_status_e'(4'b1111)
  };
  localparam unit_status_e FOREIGN_PUF_CODES[2] = '{UNIT_BUS, UNIT_HEADER};
  localparam unit_status_e FOREIGN_HELPER_CODES[2] = '{UNIT_POWER, UNIT_HEALTH};
  localparam status_e FOREIGN_DERIVE_CODES[4] = '{
      ST_ERR_POWER,
      ST_ERR_LOCKED,
      status_e'(8'h0C),
      status_e'(8'hFF)
  };

  function automatic logic [31:0] cmd_word(input logic [3:0] opcode, input logic [2:0] slot,
                                           input logic [3:0] parent, input logic [3:0] policy);
    return {16'h0, policy, parent, 1'b0, slot, opcode};
  endfunction

  // Clock, reset and bookkeeping
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned checks = 0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // APB
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  // Register front end outputs
  config_t cfg;
  logic irq;
  logic regs_busy;
  logic zeroize_req;
  logic [NUM_RECOV-1:0] recov_clear;
  logic dispatch_idle;
  logic wram_wipe;
  logic mask_seed;
  logic ks_seed;
  logic unit_clear;
  logic secret_clear;
  logic range_wipe;
  logic [WRAM_ADDR_W-1:0] range_first;
  logic [WRAM_ADDR_W-1:0] range_last;
  logic ks_clear;
  logic puf_start;
  logic puf_store;
  logic enroll_start;
  logic enroll_majority;
  logic enroll_first;
  logic enc_start;
  encoder_op_e enc_op;
  logic hlp_start;
  helper_op_e hlp_op;
  logic gmd_start;
  logic kc_start;
  keccak_mode_e kc_mode;
  keccak_client_e kc_client;
  key_dest_e key_dest;
  logic root_clear;
  logic root_promote;
  logic derive_start;
  logic [SLOT_W-1:0] derive_slot;
  logic [3:0] derive_parent;
  logic [POLICY_W-1:0] derive_policy;
  logic [LABEL_W-1:0] derive_label;
  logic regs_fsm_err;
  logic regs_fsm_mismatch;
  logic fault_posted;
  logic root_stream;
  logic pka_start;
  pka_step_e pka_step;
  logic pka_sign;
  pka_hash_e pka_hash;
  logic [MEASURE_W-1:0] measure;

  // Alert controller outputs
  logic [NUM_CG-1:0] cg_en;
  logic zeroize_start;
  logic zeroize_active;
  logic [NUM_RECOV-1:0] recov_cause;
  logic [NUM_FATAL-1:0] fatal_cause;
  logic recov_new;
  logic alert_recov;
  logic alert_fatal;
  logic fatal;
  logic alert_fsm_err;

  // Stimulus into the alert controller
  logic [NUM_RECOV-1:0] recov_event = '0;
  logic [NUM_FSM_SRC-1:0] other_fsm_err = '0;
  logic vault_mismatch = 1'b0;
  logic [NUM_CG-1:0] unit_busy;
  logic [NUM_CG-1:0] unit_wake;
  logic [NUM_FSM_SRC-1:0] fsm_err;
  logic [NUM_DUP-1:0] fsm_mismatch;

  // Responder settings
  int unsigned puf_delay = 10;
  int unsigned enroll_delay = 11;
  int unsigned enc_delay = 12;
  int unsigned hlp_delay = 9;
  int unsigned gmd_delay = 15;
  int unsigned pass_delay = 13;
  int unsigned level_delay = 14;
  int unsigned kc_delay = 8;
  int unsigned seed_delay = 4;
  int unsigned ks_seed_delay = 24;
  int unsigned derive_delay = 6;
  int unsigned puf_fail_at = 0;
  unit_status_e puf_fail_code = UNIT_OK;
  helper_op_e hlp_fail_op = HLP_HEADER;
  unit_status_e hlp_fail_code = UNIT_OK;
  logic gmd_fail_cfg = 1'b0;
  code_e tag_code_cfg = CODE_GOOD;

  // Window delays. The responders end each stage at its scheduled count when these follow
  // the schedule, and a done that never comes is a delay beyond the window.
  localparam int unsigned NEVER = 100000;
  int unsigned stage_end[WINDOW_STAGES];
  int unsigned rebuild_end;
  int unsigned feed_delay;
  int unsigned digest_delay;
  int unsigned kc_digest_delay;
  int unsigned rebuild_delay;
  int unsigned kdf_delay;
  int unsigned hmac_delay;
  int unsigned tag_check_delay;
  int unsigned enc_delay_now;
  int unsigned hlp_delay_now;
  int unsigned kc_delay_now;

  // Decoder pair lockstep flag and keystream check flag
  logic lockstep_err = 1'b0;
  logic keystream_err = 1'b0;
  logic lockstep_defer;

  // Responder outputs
  logic puf_done, puf_busy;
  logic enroll_done, enroll_busy;
  logic enc_done, enc_busy;
  logic hlp_done, hlp_busy;
  logic gmd_done, gmd_busy;
  logic pass_done, pass_busy;
  logic level_done, level_busy;
  logic kc_done, kc_busy;
  logic seed_done, seed_busy;
  logic ks_seed_done, ks_seed_busy;
  logic derive_done, derive_busy;
  int unsigned puf_starts, enroll_starts, enc_starts, hlp_starts;
  int unsigned gmd_starts, kc_starts, seed_starts, derive_starts;
  int unsigned ks_seed_starts, ks_seed_errors;
  int unsigned puf_errors, enroll_errors, enc_errors, hlp_errors;
  int unsigned gmd_errors, kc_errors, seed_errors, derive_errors;
  int unsigned pass_starts, level_starts, pass_errors, level_errors;
  unit_status_e puf_status;
  unit_status_e hlp_status;

  // Public-key engine, the vault's root stream and the end of a ranged wipe
  int unsigned pka_draw_delay = 40;
  int unsigned pka_hash_delay = 30;
  int unsigned pka_run_delay = 200;
  int unsigned root_delay = 5;
  int unsigned xof_delay = 24;
  int unsigned hash_delay = 20;
  int unsigned pka_delay_now;
  unit_status_e pka_status = UNIT_OK;
  logic [NUM_PKA_CHECKS-1:0][1:0] pka_codes = {NUM_PKA_CHECKS{CODE_GOOD}};
  logic [OUT_W-1:0] pka_out = '0;
  logic [LANE_W-1:0] measure_lanes[HASH_LANES];
  logic pka_done, pka_busy;
  logic root_done, root_busy;
  int unsigned pka_starts, pka_errors, root_starts, root_errors;
  logic measure_valid = 1'b0;
  logic [LANE_W-1:0] measure_lane = '0;
  logic range_done = 1'b0;
  int unsigned range_left = 0;

  // Work RAM wipe model: runs after every reset and on request. The busy flag rises in the
  // cycle after a request, or wipe_lag cycles later, and stays up for wipe_length cycles.
  logic wipe_busy;
  int unsigned wipe_left;
  int unsigned wipe_lag = 0;
  int unsigned wipe_length = WIPE_CYCLES;
  int unsigned lag_left;
  logic wipe_request;

  assign wipe_request = wram_wipe || zeroize_start;

  always @(posedge clk) begin
    if (!rst_n) begin
      wipe_busy <= 1'b1;
      wipe_left <= WIPE_CYCLES;
      lag_left  <= 0;
    end else begin
      if (wipe_request) begin
        lag_left <= wipe_lag;
      end else if (lag_left > 0) begin
        lag_left <= lag_left - 1;
      end

      if (wipe_request ? (wipe_lag == 0) : (lag_left == 1)) begin
        wipe_busy <= 1'b1;
        wipe_left <= wipe_length;
      end else if (wipe_left > 0) begin
        wipe_left <= wipe_left - 1;
        if (wipe_left == 1) begin
          wipe_busy <= 1'b0;
        end
      end
    end
  end

  // Zeroize against its wipe: the flag stays up, and zeroize_done waits, until the wipe
  // started by the zeroize has run
  logic zeroize_wiping = 1'b0;
  logic zeroize_wipe_seen = 1'b0;
  logic watch_zeroize_irq = 1'b0;
  int unsigned zeroize_wipe_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      zeroize_wiping <= 1'b0;
      zeroize_wipe_seen <= 1'b0;
    end else if (zeroize_start) begin
      zeroize_wiping <= 1'b1;
      zeroize_wipe_seen <= 1'b0;
    end else if (zeroize_wiping) begin
      if (wipe_busy) begin
        zeroize_wipe_seen <= 1'b1;
      end
      if (zeroize_wipe_seen && !wipe_busy) begin
        zeroize_wiping <= 1'b0;
      end else begin
        zeroize_wipe_cycles <= zeroize_wipe_cycles + 1;
        if (!zeroize_active) begin
          $error("zeroize flag down before the work RAM wipe has run");
          errors <= errors + 1;
        end
        if (watch_zeroize_irq && irq) begin
          $error("zeroize_done raised before the work RAM wipe has run");
          errors <= errors + 1;
        end
      end
    end
  end

  // Vault model: root, slots and the derive check in the specified order
  logic root_valid;
  logic [NUM_SLOTS-1:0] slot_valid;
  logic [NUM_SLOTS-1:0] slot_locked;
  logic [NUM_SLOTS-1:0][POLICY_W-1:0] slot_policy;
  status_e derive_check;
  logic [LABEL_W-1:0] derive_label_seen;

  // A forced check stands for a vault that reports a code outside its own set
  logic derive_check_forced = 1'b0;
  status_e derive_check_force = ST_OK;

  always_comb begin
    derive_check = ST_OK;
    if (derive_check_forced) begin
      derive_check = derive_check_force;
    end else if (slot_locked[derive_slot]) begin
      derive_check = ST_ERR_SLOT_LOCKED;
    end else if ((derive_parent != PARENT_ROOT) && ((derive_parent > 4'd8) ||
                 !slot_valid[derive_parent[2:0]] || slot_policy[derive_parent[2:0]][2] ||
                 (derive_parent[2:0] == derive_slot))) begin
      derive_check = ST_ERR_PARENT;
    end else if ((derive_parent == PARENT_ROOT) && !root_valid) begin
      derive_check = ST_ERR_NO_ROOT;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || zeroize_active) begin
      root_valid  <= 1'b0;
      slot_valid  <= '0;
      slot_locked <= '0;
      slot_policy <= '0;
    end else begin
      if (root_clear) begin
        root_valid <= 1'b0;
      end
      if (root_promote) begin
        root_valid <= 1'b1;
      end
      if (derive_start) begin
        derive_label_seen <= derive_label;
      end
      if (derive_done) begin
        slot_valid[derive_slot]  <= 1'b1;
        slot_locked[derive_slot] <= derive_policy[3];
        slot_policy[derive_slot] <= derive_policy;
      end
    end
  end

  // Unit status returned with done
  always_comb begin
    puf_status = UNIT_OK;
    if ((puf_fail_code != UNIT_OK) && (puf_starts == puf_fail_at)) begin
      puf_status = puf_fail_code;
    end
    hlp_status = UNIT_OK;
    if ((hlp_fail_code != UNIT_OK) && (hlp_op == hlp_fail_op)) begin
      hlp_status = hlp_fail_code;
    end
  end

  // Pick each window operation's delay by its select, which holds from the start
  always_comb begin
    enc_delay_now = enc_delay;
    if (enc_op == ENC_FEED) enc_delay_now = feed_delay;
    if (enc_op == ENC_REBUILD) enc_delay_now = rebuild_delay;
    hlp_delay_now = hlp_delay;
    if (hlp_op == HLP_DIGEST) hlp_delay_now = digest_delay;
    if (hlp_op == HLP_TAG_CHECK) hlp_delay_now = tag_check_delay;
    kc_delay_now = kc_delay;
    if (kc_mode == KM_XOF) kc_delay_now = xof_delay;
    if (kc_mode == KM_HASH) kc_delay_now = hash_delay;
    if (kc_mode == KM_DIGEST) kc_delay_now = kc_digest_delay;
    if ((kc_mode == KM_KDF) && (kc_client == KC_ENCODER)) kc_delay_now = kdf_delay;
    if (kc_mode == KM_HMAC) kc_delay_now = hmac_delay;
  end

  tb_unit_responder #(
      .OP_W(1),
      .NAME("puf")
  ) u_puf (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_clear (unit_clear),
      .i_start (puf_start),
      .i_op    (puf_store),
      .i_delay (puf_delay),
      .o_done  (puf_done),
      .o_busy  (puf_busy),
      .o_starts(puf_starts),
      .o_errors(puf_errors)
  );

  tb_unit_responder #(
      .OP_W(2),
      .NAME("enroll")
  ) u_enroll (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_clear (unit_clear),
      .i_start (enroll_start),
      .i_op    ({enroll_majority, enroll_first}),
      .i_delay (enroll_delay),
      .o_done  (enroll_done),
      .o_busy  (enroll_busy),
      .o_starts(enroll_starts),
      .o_errors(enroll_errors)
  );

  tb_unit_responder #(
      .OP_W(2),
      .NAME("encoder")
  ) u_encoder (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_clear (unit_clear),
      .i_start (enc_start),
      .i_op    (enc_op),
      .i_delay (enc_delay_now),
      .o_done  (enc_done),
      .o_busy  (enc_busy),
      .o_starts(enc_starts),
      .o_errors(enc_errors)
  );

  tb_unit_responder #(
      .OP_W(3),
      .NAME("helper")
  ) u_helper (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_clear (unit_clear),
      .i_start (hlp_start),
      .i_op    (hlp_op),
      .i_delay (hlp_delay_now),
      .o_done  (hlp_done),
      .o_busy  (hlp_busy),
      .o_starts(hlp_starts),
      .o_errors(hlp_errors)
  );

  tb_unit_responder #(
      .OP_W(1),
      .NAME("gmd")
  ) u_gmd (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_clear (unit_clear),
      .i_start (gmd_start),
      .i_op    (1'b0),
      .i_delay (gmd_delay),
      .o_done  (gmd_done),
      .o_busy  (gmd_busy),
      .o_starts(gmd_starts),
      .o_errors(gmd_errors)
  );

  // The decoder pair's last level-1 transfer and level-1 done, which follow the GMD start
  tb_unit_responder #(
      .OP_W(1),
      .NAME("pass")
  ) u_pass (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_clear (unit_clear),
      .i_start (gmd_start),
      .i_op    (1'b0),
      .i_delay (pass_delay),
      .o_done  (pass_done),
      .o_busy  (pass_busy),
      .o_starts(pass_starts),
      .o_errors(pass_errors)
  );

  tb_unit_responder #(
      .OP_W(1),
      .NAME("level")
  ) u_level (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_clear (unit_clear),
      .i_start (gmd_start),
      .i_op    (1'b0),
      .i_delay (level_delay),
      .o_done  (level_done),
      .o_busy  (level_busy),
      .o_starts(level_starts),
      .o_errors(level_errors)
  );

  // The key destination is left out of the Keccak select, because a post forced at the
  // window's end count returns it to none while the Keccak unit still runs. So is the
  // client of a SHAKE256 operation of an attest command, which moves from the vault to
  // the engine after the root lanes.
  tb_unit_responder #(
      .OP_W(6),
      .NAME("keccak")
  ) u_keccak (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_clear (unit_clear),
      .i_start (kc_start),
      .i_op    ({(kc_mode == KM_XOF) ? KC_VAULT : kc_client, kc_mode}),
      .i_delay (kc_delay_now),
      .o_done  (kc_done),
      .o_busy  (kc_busy),
      .o_starts(kc_starts),
      .o_errors(kc_errors)
  );

  tb_unit_responder #(
      .OP_W(1),
      .NAME("seed")
  ) u_seed (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_clear (unit_clear),
      .i_start (mask_seed),
      .i_op    (1'b0),
      .i_delay (seed_delay),
      .o_done  (seed_done),
      .o_busy  (seed_busy),
      .o_starts(seed_starts),
      .o_errors(seed_errors)
  );

  // Keystream generator, cleared with the units and at the end of a derive as in the top
  // level. A delay of NEVER stands for an entropy acknowledge that is withheld.
  tb_unit_responder #(
      .OP_W(1),
      .NAME("kseed")
  ) u_ks_seed (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_clear (unit_clear || ks_clear),
      .i_start (ks_seed),
      .i_op    (1'b0),
      .i_delay (ks_seed_delay),
      .o_done  (ks_seed_done),
      .o_busy  (ks_seed_busy),
      .o_starts(ks_seed_starts),
      .o_errors(ks_seed_errors)
  );

  // Generator seeded since its last seed done, until its next clear
  logic ks_seeded = 1'b0;
  int unsigned unseeded_kc_starts = 0;
  int unsigned seed_kept_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n || unit_clear || ks_clear) begin
      ks_seeded <= 1'b0;
    end else if (ks_seed_done) begin
      ks_seeded <= 1'b1;
    end
    if (rst_n && kc_start && !ks_seeded) begin
      $error("Keccak started without a keystream seed");
      unseeded_kc_starts <= unseeded_kc_starts + 1;
    end
    if (rst_n && dispatch_idle && ks_seeded) begin
      seed_kept_cycles <= seed_kept_cycles + 1;
    end
  end

  tb_unit_responder #(
      .OP_W(SLOT_W + 4 + POLICY_W),
      .NAME("vault")
  ) u_vault (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_clear (zeroize_active),
      .i_start (derive_start),
      .i_op    ({derive_slot, derive_parent, derive_policy}),
      .i_delay (derive_delay),
      .o_done  (derive_done),
      .o_busy  (derive_busy),
      .o_starts(derive_starts),
      .o_errors(derive_errors)
  );

  // Engine: each step answers after its own delay. A MEASURE hash hands its four result
  // lanes on in the four cycles before its done.
  always_comb begin
    pka_delay_now = pka_draw_delay;
    if (pka_step == PKA_HASH) pka_delay_now = pka_hash_delay;
    if (pka_step == PKA_RUN) pka_delay_now = pka_run_delay;
  end

  tb_unit_responder #(
      .OP_W(6),
      .NAME("engine")
  ) u_pka (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_clear (unit_clear || zeroize_active),
      .i_start (pka_start),
      .i_op    ({pka_sign, pka_step, pka_hash}),
      .i_delay (pka_delay_now),
      .o_done  (pka_done),
      .o_busy  (pka_busy),
      .o_starts(pka_starts),
      .o_errors(pka_errors)
  );

  always @(posedge clk) begin
    measure_valid <= 1'b0;
    measure_lane  <= '0;
    if (rst_n && pka_busy && (pka_step == PKA_HASH) && (pka_hash == PH_MEASURE) &&
        (u_pka.remaining <= HASH_LANES + 1) && (u_pka.remaining > 1)) begin
      measure_valid <= 1'b1;
      measure_lane  <= measure_lanes[HASH_LANES+1-u_pka.remaining];
    end
  end

  tb_unit_responder #(
      .OP_W(1),
      .NAME("root stream")
  ) u_root_stream (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_clear (zeroize_active),
      .i_start (root_stream),
      .i_op    (1'b0),
      .i_delay (root_delay),
      .o_done  (root_done),
      .o_busy  (root_busy),
      .o_starts(root_starts),
      .o_errors(root_errors)
  );

  // A ranged wipe writes one row a cycle and reads its last row back, and its done comes
  // with that read
  always @(posedge clk) begin
    range_done <= 1'b0;
    if (!rst_n || wram_wipe || zeroize_start) begin
      range_left <= 0;
    end else if (range_wipe) begin
      range_left <= int'(range_last) - int'(range_first) + 2;
    end else if (range_left > 0) begin
      range_left <= range_left - 1;
      range_done <= (range_left == 2);
    end
  end

  // Gated clock of the register front end, as in the top level
  logic regs_clk;

  always_comb begin
    unit_busy = '0;
    unit_wake = '0;
    unit_busy[CG_REGS] = regs_busy;
    unit_wake[CG_REGS] = psel | zeroize_start | zeroize_active | recov_new | fatal;
    unit_busy[CG_PUF] = puf_busy;
    unit_wake[CG_PUF] = puf_start | unit_clear;
    fsm_err = other_fsm_err;
    fsm_err[FS_REGS] = regs_fsm_err;
    fsm_mismatch = '0;
    fsm_mismatch[DUP_DISPATCH] = regs_fsm_mismatch;
    fsm_mismatch[DUP_VAULT] = vault_mismatch;
  end

  igp_cg u_regs_cg (
      .i_clk    (clk),
      .i_en     (cg_en[CG_REGS]),
      .i_test_en(1'b0),
      .o_clk    (regs_clk)
  );

  igp_regs u_regs (
      .i_clk            (regs_clk),
      .i_rst_n          (rst_n),
      .i_psel           (psel),
      .i_penable        (penable),
      .i_pwrite         (pwrite),
      .i_paddr          (paddr),
      .i_pwdata         (pwdata),
      .i_pstrb          (pstrb),
      .i_pprot          (pprot),
      .o_prdata         (prdata),
      .o_pready         (pready),
      .o_pslverr        (pslverr),
      .o_cfg            (cfg),
      .o_irq            (irq),
      .o_busy           (regs_busy),
      .o_zeroize_req    (zeroize_req),
      .i_zeroize_start  (zeroize_start),
      .i_zeroize_active (zeroize_active),
      .i_fatal          (fatal),
      .i_recov_cause    (recov_cause),
      .i_fatal_cause    (fatal_cause),
      .i_recov_new      (recov_new),
      .o_recov_clear    (recov_clear),
      .o_dispatch_idle  (dispatch_idle),
      .o_fault_posted   (fault_posted),
      .i_root_valid     (root_valid),
      .i_slot_valid     (slot_valid),
      .i_slot_locked    (slot_locked),
      .i_slot_policy    (slot_policy),
      .o_wram_wipe      (wram_wipe),
      .i_wipe_busy      (wipe_busy),
      .o_mask_seed      (mask_seed),
      .i_mask_seed_done (seed_done),
      .o_ks_seed        (ks_seed),
      .i_ks_seed_done   (ks_seed_done),
      .o_unit_clear     (unit_clear),
      .o_ks_clear       (ks_clear),
      .o_secret_clear   (secret_clear),
      .o_range_wipe     (range_wipe),
      .o_range_first    (range_first),
      .o_range_last     (range_last),
      .i_range_done     (range_done),
      .o_puf_start      (puf_start),
      .o_puf_store      (puf_store),
      .i_puf_done       (puf_done),
      .i_puf_status     (puf_status),
      .i_puf_busy       (puf_busy),
      .o_enroll_start   (enroll_start),
      .o_enroll_majority(enroll_majority),
      .o_enroll_first   (enroll_first),
      .i_enroll_done    (enroll_done),
      .i_enroll_busy    (enroll_busy),
      .o_enc_start      (enc_start),
      .o_enc_op         (enc_op),
      .i_enc_done       (enc_done),
      .i_enc_busy       (enc_busy),
      .o_hlp_start      (hlp_start),
      .o_hlp_op         (hlp_op),
      .i_hlp_done       (hlp_done),
      .i_hlp_status     (hlp_status),
      .i_hlp_tag_code   (tag_code_cfg),
      .i_hlp_busy       (hlp_busy),
      .o_gmd_start      (gmd_start),
      .i_pass_done      (pass_done),
      .i_level_done     (level_done),
      .i_gmd_done       (gmd_done),
      .i_gmd_fail       (gmd_fail_cfg),
      .i_gmd_busy       (gmd_busy),
      .i_rm_busy        (1'b0),
      .i_lockstep_err   (lockstep_err),
      .i_keystream_err  (keystream_err),
      .o_lockstep_defer (lockstep_defer),
      .o_kc_start       (kc_start),
      .o_kc_mode        (kc_mode),
      .o_kc_client      (kc_client),
      .i_kc_done        (kc_done),
      .i_kc_busy        (kc_busy),
      .o_key_dest       (key_dest),
      .o_root_clear     (root_clear),
      .o_root_promote   (root_promote),
      .o_derive_start   (derive_start),
      .o_derive_slot    (derive_slot),
      .o_derive_parent  (derive_parent),
      .o_derive_policy  (derive_policy),
      .o_derive_label   (derive_label),
      .i_derive_check   (derive_check),
      .i_derive_done    (derive_done),
      .i_vault_fsm_busy (derive_busy || root_busy),
      .o_root_stream    (root_stream),
      .i_root_stream_done(root_done),
      .o_pka_start      (pka_start),
      .o_pka_step       (pka_step),
      .o_pka_sign       (pka_sign),
      .o_pka_hash       (pka_hash),
      .i_pka_done       (pka_done),
      .i_pka_status     (pka_status),
      .i_pka_codes      (pka_codes),
      .i_pka_busy       (pka_busy),
      .i_pka_out        (pka_out),
      .i_measure_valid  (measure_valid),
      .i_measure_lane   (measure_lane),
      .o_measure        (measure),
      .o_fsm_err        (regs_fsm_err),
      .o_fsm_mismatch   (regs_fsm_mismatch)
  );

  igp_alert_pwr u_alert_pwr (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cg_test_en    (1'b0),
      .i_unit_busy     (unit_busy),
      .i_unit_wake     (unit_wake),
      .o_cg_en         (cg_en),
      .i_recov_event   (recov_event),
      .i_recov_clear   (recov_clear),
      .i_fsm_err       (fsm_err),
      .i_fsm_mismatch  (fsm_mismatch),
      .i_fault_posted  (fault_posted),
      .i_lockstep_err  (lockstep_err),
      .i_keystream_err (keystream_err),
      .i_lockstep_defer(lockstep_defer),
      .i_zeroize_req   (zeroize_req),
      .i_wipe_busy     (wipe_busy),
      .i_dispatch_idle (dispatch_idle),
      .o_zeroize_start (zeroize_start),
      .o_zeroize_active(zeroize_active),
      .o_recov_cause   (recov_cause),
      .o_fatal_cause   (fatal_cause),
      .o_recov_new     (recov_new),
      .o_alert_recov   (alert_recov),
      .o_alert_fatal   (alert_fatal),
      .o_fatal         (fatal),
      .o_fsm_err       (alert_fsm_err)
  );

  // Start log: one line per cycle with every start and pulse of that cycle
  string events[$];

  // Ranged wipes, each placed before the start line that follows it or comes with it
  string range_wipes[$];

  function automatic string join_item(input string line, input string item);
    return (line == "") ? item : {line, " + ", item};
  endfunction

  always @(posedge clk) begin
    string line;
    line = "";
    if (rst_n) begin
      if (root_clear) line = join_item(line, "root_clear");
      if (root_promote) line = join_item(line, "root_promote");
      if (unit_clear) line = join_item(line, "clear");
      if (wram_wipe) line = join_item(line, "wipe");
      if (enc_start) line = join_item(line, {"enc ", enc_op.name()});
      if (mask_seed) line = join_item(line, "seed");
      if (ks_seed) line = join_item(line, "kseed");
      if (puf_start) line = join_item(line, puf_store ? "puf store" : "puf stream");
      if (enroll_start) begin
        line = join_item(line, enroll_majority ?
                         "enroll majority" : (enroll_first ? "enroll first" : "enroll acc"));
      end
      if (hlp_start) line = join_item(line, {"hlp ", hlp_op.name()});
      if (gmd_start) line = join_item(line, "gmd");
      if (kc_start) begin
        line =
            join_item(line, {"kc ", kc_mode.name(), " ", kc_client.name(), " ", key_dest.name()});
      end
      if (derive_start) line = join_item(line, "derive");
      if (root_stream) line = join_item(line, "root");
      if (pka_start) begin
        line = join_item(line, (pka_step == PKA_HASH) ? {"pka ", pka_hash.name()} :
                         {"pka ", pka_step.name()});
      end
      if (ks_clear && (u_regs.u_dispatch.cmd_r.opcode inside {OP_ATTEST_KEY, OP_ATTEST_SIGN,
                                                              OP_MEASURE})) begin
        line = join_item(line, "kclear");
      end
      // Build the clear's note apart, because Verilator pads a conditional string operand
      if (range_wipe) begin
        string with_clear;
        with_clear = "";
        if (secret_clear) with_clear = " with the response clear";
        range_wipes.push_back($sformatf("rows %0d to %0d%s at start line %0d", range_first,
                                        range_last, with_clear, events.size()));
      end
      if (line != "") events.push_back(line);
    end
  end

  // Pulse counters and the reconstruct window
  int unsigned zeroize_starts = 0;
  int unsigned zeroize_reqs = 0;
  int unsigned clears = 0;
  int unsigned result_push_cycle = 0;
  int unsigned window_start = 0;
  int unsigned window_length = 0;
  int unsigned window_ok = 0;
  int unsigned clear_offsets[$];
  logic window_open = 1'b0;
  logic irq_prev = 1'b0;
  int unsigned regs_edges = 0;
  int unsigned reset_cycles_checked = 0;
  int unsigned idle_key_dest_errors = 0;
  logic stage1_started = 1'b0;
  logic clear_prev = 1'b0;
  int unsigned busy_after_clear = 0;
  int unsigned irq_rise_cycle = 0;
  int unsigned fatal_rise_cycle = 0;
  logic fatal_prev = 1'b0;

  always @(posedge regs_clk) begin
    regs_edges <= regs_edges + 1;
  end

  always @(posedge clk) begin
    irq_prev <= irq;
    fatal_prev <= alert_fatal;
    if (rst_n && irq && !irq_prev) irq_rise_cycle <= cycle;
    if (rst_n && alert_fatal && !fatal_prev) fatal_rise_cycle <= cycle;
    if (rst_n && zeroize_start) zeroize_starts <= zeroize_starts + 1;
    if (rst_n && zeroize_req) zeroize_reqs <= zeroize_reqs + 1;
    if (rst_n && unit_clear) clears <= clears + 1;
    if (rst_n && u_regs.res_push) result_push_cycle <= cycle;
    if (hlp_start && (hlp_op == HLP_DIGEST) && gmd_start) stage1_started <= 1'b1;

    // Every unit is idle in the cycle after a clear, whether its done came or not
    clear_prev <= unit_clear;
    if (rst_n && clear_prev &&
        (puf_busy || enroll_busy || enc_busy || hlp_busy || gmd_busy || kc_busy || seed_busy ||
         ks_seed_busy)) begin
      busy_after_clear <= busy_after_clear + 1;
    end
    if (rst_n && secret_clear && window_open) begin
      clear_offsets.push_back(cycle - window_start);
    end
    if (hlp_done && (hlp_op == HLP_FETCH) && (hlp_status == UNIT_OK)) begin
      window_start <= cycle;
      window_open  <= 1'b1;
    end
    if (window_open && irq && !irq_prev) begin
      window_length <= cycle - window_start;
      window_open   <= 1'b0;
    end
    if (!rst_n) begin
      window_open <= 1'b0;
    end

    // Reset quiets the outputs and forces every clock on
    if (!rst_n) begin
      reset_cycles_checked <= reset_cycles_checked + 1;
      if (pready !== 1'b0) begin
        $error("o_pready high in a reset cycle");
        errors <= errors + 1;
      end
      if (cg_en !== '1) begin
        $error("clock enables not forced in reset: %b", cg_en);
        errors <= errors + 1;
      end
    end

    // The key destination is none except in reconstruct stage 2 and in a derive
    if (rst_n && (key_dest == KD_ROOT) && !((kc_mode == KM_KDF) && (kc_client == KC_ENCODER))) begin
      idle_key_dest_errors <= idle_key_dest_errors + 1;
    end
    if (rst_n && (key_dest == KD_SLOT) && !((kc_mode == KM_DERIVE) && (kc_client == KC_VAULT))) begin
      idle_key_dest_errors <= idle_key_dest_errors + 1;
    end
  end

  // Checks
  task automatic check(input logic condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("check failed: %s", what);
    end
  endtask

  task automatic check_eq(input logic [31:0] actual, input logic [31:0] expected,
                          input string what);
    checks++;
    if (actual !== expected) begin
      errors++;
      $error("check failed: %s: got %08h, expected %08h", what, actual, expected);
    end
  endtask

  // One APB access; o_pready is sampled at each rising edge
  int unsigned last_wait = 0;
  int unsigned last_ready_cycle = 0;

  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strobe, input logic [2:0] prot, output logic [31:0] rdata,
                     output logic err);
    int unsigned waited;
    // Start one step after the edge, so a back-to-back access overrides the previous idle
    #1;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= write ? strobe : 4'h0;
    pprot   <= prot;
    @(posedge clk);
    penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > POLL_LIMIT) begin
        $fatal(1, "APB access to %03h never completed", addr);
      end
    end while (pready !== 1'b1);
    rdata = prdata;
    err = pslverr;
    last_wait = waited;
    last_ready_cycle = cycle;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  // One access in which every APB input changes for one time step in the middle of both
  // access cycles and is restored before the next edge, so the access stays legal at every
  // edge. The outputs must hold, because they come from registers. psel changes only while
  // the clock is high, when the clock gate's latch is closed.
  task automatic glitch_access(input logic write, input logic [11:0] addr, input logic [31:0] data,
                               input logic [11:0] other_addr, input logic [31:0] expected);
    logic held_ready;
    logic held_err;
    logic [31:0] held_data;
    logic [31:0] ready_data;
    logic ready_seen;
    string input_name;

    #1;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= write ? 4'hf : 4'h0;
    pprot   <= 3'b001;
    @(posedge clk);
    penable <= 1'b1;
    ready_seen = 1'b0;
    ready_data = '0;
    for (int unsigned access_cycle = 1; access_cycle <= 2; access_cycle++) begin
      #1;
      held_ready = pready;
      held_err   = pslverr;
      held_data  = prdata;
      if (held_ready === 1'b1) begin
        ready_seen = 1'b1;
        ready_data = held_data;
        check(!held_err, $sformatf("glitched access to %03h without error", addr));
      end
      for (int unsigned step = 0; step < 7; step++) begin
        // Change one input for one time step
        case (step)
          0: begin
            psel = 1'b0;
            input_name = "i_psel";
          end
          1: begin
            penable = 1'b0;
            input_name = "i_penable";
          end
          2: begin
            paddr = other_addr;
            input_name = "i_paddr";
          end
          3: begin
            pprot = 3'b000;
            input_name = "i_pprot";
          end
          4: begin
            pwrite = !write;
            input_name = "i_pwrite";
          end
          5: begin
            pstrb = 4'b0101;
            input_name = "i_pstrb";
          end
          default: begin
            pwdata = ~data;
            input_name = "i_pwdata";
          end
        endcase
        #1;
        checks++;
        if ((pready !== held_ready) || (pslverr !== held_err) || (prdata !== held_data)) begin
          errors++;
          $error(
              "%s %03h, access cycle %0d: outputs follow %s (pready %b to %b, pslverr %b to %b, prdata %08h to %08h)",
              write ? "write" : "read", addr, access_cycle, input_name, held_ready, pready,
              held_err, pslverr, held_data, prdata);
        end

        // Restore it
        psel    = 1'b1;
        penable = 1'b1;
        paddr   = addr;
        pprot   = 3'b001;
        pwrite  = write;
        pstrb   = write ? 4'hf : 4'h0;
        pwdata  = data;
      end
      @(posedge clk);
    end
    check(ready_seen, $sformatf("glitched access to %03h ready in its second access cycle", addr));
    if (!write) begin
      check_eq(ready_data, expected, $sformatf("glitched read of %03h", addr));
    end
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input logic expect_err = 1'b0, input logic [3:0] strobe = 4'hf,
                           input logic [2:0] prot = 3'b001);
    logic [31:0] unused;
    logic err;
    apb(1'b1, addr, data, strobe, prot, unused, err);
    checks++;
    if (err !== expect_err) begin
      errors++;
      $error("write %03h = %08h: pslverr %b, expected %b", addr, data, err, expect_err);
    end
    if (last_wait != 2) begin
      errors++;
      $error("write %03h: ready after %0d access cycles, expected 2", addr, last_wait);
    end
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data,
                          input logic expect_err = 1'b0, input logic [2:0] prot = 3'b001);
    logic err;
    apb(1'b0, addr, 32'h0, 4'h0, prot, data, err);
    checks++;
    if (err !== expect_err) begin
      errors++;
      $error("read %03h: pslverr %b, expected %b", addr, err, expect_err);
    end
    if (last_wait != 2) begin
      errors++;
      $error("read %03h: ready after %0d access cycles, expected 2", addr, last_wait);
    end
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] expected,
                            input string what);
    logic [31:0] data;
    read_reg(addr, data);
    check_eq(data, expected, what);
  endtask

  task automatic expect_field(input logic [11:0] addr, input logic [31:0] mask,
                              input logic [31:0] expected, input string what);
    logic [31:0] data;
    read_reg(addr, data);
    check_eq(data & mask, expected, what);
  endtask

  // Write each byte of a 16-bit power register on its own strobe
  task automatic power_byte_strobes(input logic [11:0] addr, input string name);
    write_reg(addr, 32'hFFFF_5AC3, 1'b0, 4'b0010);
    expect_reg(addr, 32'h0000_5AFF, $sformatf("%s byte 1 only", name));
    write_reg(addr, 32'hFFFF_FF3C, 1'b0, 4'b0001);
    expect_reg(addr, 32'h0000_5A3C, $sformatf("%s byte 0 only", name));
    write_reg(addr, 32'h0000_0000, 1'b0, 4'b1100);
    expect_reg(addr, 32'h0000_5A3C, $sformatf("%s bytes 3 and 2 hold no field", name));
  endtask

  task automatic push(input logic [31:0] word, input logic expect_err = 1'b0);
    write_reg(A_CMD, word, expect_err);
  endtask

  // Poll RESULT until a result pops, then compare it
  task automatic pop_result(input logic [3:0] opcode, input logic [7:0] status, input string what);
    logic [31:0] data;
    int unsigned polls;
    polls = 0;
    do begin
      read_reg(A_RESULT, data);
      polls++;
      if (polls > POLL_LIMIT) begin
        $fatal(1, "%s: no result", what);
      end
    end while (data[31] !== 1'b1);
    check_eq(data, {1'b1, 19'h0, opcode, status}, what);
  endtask

  // Wait until no command runs or waits and the wipe is over
  task automatic wait_quiet();
    logic [31:0] data;
    int unsigned polls;
    polls = 0;
    do begin
      read_reg(A_STATUS, data);
      polls++;
      if (polls > POLL_LIMIT) begin
        $fatal(1, "dispatcher never settled, STATUS %08h", data);
      end
    end while ((data[0] !== 1'b0) || (data[3:1] !== 3'd0) || (data[10:9] !== 2'b00));
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic expect_events(input string expected[$], input string what);
    checks++;
    if (events.size() != expected.size()) begin
      errors++;
      $error("%s: %0d start lines, expected %0d", what, events.size(), expected.size());
      foreach (events[i]) $display("  got      %0d: %s", i, events[i]);
      foreach (expected[i]) $display("  expected %0d: %s", i, expected[i]);
      return;
    end
    foreach (expected[i]) begin
      if (events[i] != expected[i]) begin
        errors++;
        $error("%s: line %0d is '%s', expected '%s'", what, i, events[i], expected[i]);
      end
    end
  endtask

  // One ranged wipe of the response rows with the response clear, after the KDF's start line
  // and no later than the next start line
  task automatic expect_range_wipe(input int unsigned last, input int unsigned line,
                                   input string what);
    string expected;
    expected = $sformatf("rows %0d to %0d with the response clear at start line %0d",
                         RESPONSE_ROW0, last, line);
    checks++;
    if ((range_wipes.size() != 1) || (range_wipes[0] != expected)) begin
      errors++;
      $error("%s: %0d ranged wipes, expected one of %s", what, range_wipes.size(), expected);
      foreach (range_wipes[i]) $display("  got %s", range_wipes[i]);
    end
  endtask

  task automatic default_delays();
    puf_delay = 10;
    enroll_delay = 11;
    enc_delay = 12;
    hlp_delay = 9;
    kc_delay = 8;
    schedule_delays();
    seed_delay = 4;
    ks_seed_delay = 24;
    derive_delay = 6;
    puf_fail_code = UNIT_OK;
    hlp_fail_code = UNIT_OK;
    gmd_fail_cfg = 1'b0;
    tag_code_cfg = CODE_GOOD;
    lockstep_err <= 1'b0;
    keystream_err <= 1'b0;
    pka_status = UNIT_OK;
    pka_codes = {NUM_PKA_CHECKS{CODE_GOOD}};
    pka_draw_delay = 40;
    pka_hash_delay = 30;
    pka_run_delay = 200;
    root_delay = 5;
    xof_delay = 24;
    hash_delay = 20;
  endtask

  // Window delays that end every stage at its scheduled count. A responder started in the
  // cycle after a stage ends is done the given delay plus two cycles later. The digest ends
  // inside the level-1 GMD step, as in the block.
  task automatic schedule_delays();
    pass_delay      = stage_end[STAGE_PASS1] - 2;
    level_delay     = stage_end[STAGE_GMD1] - 2;
    feed_delay      = stage_end[STAGE_PASS2] - 2;
    gmd_delay       = stage_end[STAGE_GMD2] - 2;
    digest_delay    = stage_end[STAGE_GMD1] - 228;
    kc_digest_delay = stage_end[STAGE_GMD1] - 83;
    kdf_delay       = stage_end[STAGE_KDF] - stage_end[STAGE_GMD2] - 2;
    rebuild_delay   = rebuild_end - stage_end[STAGE_GMD2] - 2;
    hmac_delay      = stage_end[STAGE_HMAC] - stage_end[STAGE_KDF] - 2;
    tag_check_delay = stage_end[STAGE_CHECK] - stage_end[STAGE_HMAC] - 2;
  endtask

  // Expected start sequences, from the design guide
  function automatic void enroll_sequence(ref string expected[$]);
    expected = {"enc ENC_DRAW", "seed", "kseed", "puf stream + enroll first"};
    for (int readout = 1; readout < READOUTS; readout++) begin
      expected.push_back("puf stream + enroll acc");
    end
    expected.push_back("enroll majority + kc KM_KDF KC_ENROLL KD_NONE");
    expected.push_back("hlp HLP_HEADER");
    expected.push_back("hlp HLP_DIGEST + kc KM_DIGEST KC_HELPER KD_NONE");
    expected.push_back("kc KM_HMAC KC_HELPER KD_NONE");
    expected.push_back("hlp HLP_TAG_WRITE");
    expected.push_back("hlp HLP_STORE");
    expected.push_back("clear + wipe");
  endfunction

  function automatic void reconstruct_sequence(ref string expected[$], input string finish);
    expected = {
      "root_clear + enc ENC_DRAW",
      "seed",
      "kseed",
      "puf store",
      "hlp HLP_FETCH",
      "enc ENC_FEED + hlp HLP_DIGEST + gmd + kc KM_DIGEST KC_HELPER KD_NONE",
      "enc ENC_REBUILD + kc KM_KDF KC_ENCODER KD_ROOT",
      "kc KM_HMAC KC_HELPER KD_NONE",
      "hlp HLP_TAG_CHECK",
      finish,
      "clear + wipe"
    };
  endfunction

  // Zeroize once the start line of a step appears, and check that the step was the last
  task automatic zeroize_in_step(input logic [31:0] word, input int unsigned line,
                                 input string what);
    int unsigned polls;
    events.delete();
    push(word);
    polls = 0;
    while (events.size() <= line) begin
      wait_cycles(1);
      polls++;
      if (polls > POLL_LIMIT) $fatal(1, "%s: step never started", what);
    end
    write_reg(A_ZEROIZE, 32'h1);
    wait_quiet();
    for (int i = line + 1; i < events.size(); i++) begin
      check(events[i] == "clear", $sformatf("%s: start after the zeroize: %s", what, events[i]));
    end
    expect_reg(A_DISCARDED, 32'd1, {what, ": DISCARDED counts the running command"});
    expect_reg(A_RESULT, 32'h0, {what, ": no result"});
    expect_field(A_INTR_STATE, 32'h2, 32'h2, {what, ": INTR_STATE.zeroize_done"});
    write_reg(A_INTR_STATE, 32'h7);
  endtask

  // Withhold the keystream seed: the command waits in its seed draw with no time limit,
  // starts nothing more, and the zeroize ends it
  task automatic seed_withheld(input logic [31:0] word, input int unsigned line,
                               input string what);
    int unsigned polls;
    ks_seed_delay = NEVER;
    events.delete();
    push(word);
    polls = 0;
    while (events.size() <= line) begin
      wait_cycles(1);
      polls++;
      if (polls > POLL_LIMIT) $fatal(1, "%s: seed draw never started", what);
    end
    wait_cycles(2 * WINDOW_CYCLES);
    check((events.size() == line + 1) && (events[line] == "kseed"), $sformatf(
          "%s: the seed request is the last start, %0d lines", what, events.size()));
    expect_field(A_STATUS, 32'h1, 32'h1, {what, ": STATUS.busy while the seed waits"});
    expect_reg(A_RESULT, 32'h0, {what, ": no result while the seed waits"});
    write_reg(A_ZEROIZE, 32'h1);
    wait_quiet();
    for (int i = line + 1; i < events.size(); i++) begin
      check(events[i] == "clear", $sformatf("%s: start after the zeroize: %s", what, events[i]));
    end
    check(!ks_seed_busy, {what, ": seed draw ended by the zeroize"});
    expect_reg(A_DISCARDED, 32'd1, {what, ": DISCARDED counts the waiting command"});
    expect_reg(A_RESULT, 32'h0, {what, ": no result"});
    write_reg(A_INTR_STATE, 32'h7);
    default_delays();
  endtask

  // Queue a derive behind the wipe that ends an enroll, and zeroize as that wipe is
  // about to end. The derive is either still queued or running, so it is discarded.
  task automatic zeroize_at_derive_start(input int unsigned wipe_cycles_left);
    string what;
    int unsigned polls;
    what = $sformatf("zeroize %0d cycles before a queued derive", wipe_cycles_left);
    events.delete();
    push(cmd_word(C_ENROLL, 3'd0, 4'd0, 4'd0));
    polls = 0;
    while ((events.size() == 0) || (events[events.size()-1] != "clear + wipe")) begin
      wait_cycles(1);
      polls++;
      if (polls > POLL_LIMIT) $fatal(1, "%s: enroll never ended", what);
    end
    push(cmd_word(C_DERIVE, 3'd2, 4'd8, 4'b0000));
    while (!wipe_busy || (wipe_left > wipe_cycles_left)) wait_cycles(1);
    write_reg(A_ZEROIZE, 32'h1);
    wait_quiet();
    expect_reg(A_DISCARDED, 32'd1, {what, ": DISCARDED counts the derive"});
    pop_result(C_ENROLL, R_OK, {what, ": enroll result kept"});
    expect_reg(A_RESULT, 32'h0, {what, ": no derive result"});
    write_reg(A_INTR_STATE, 32'h7);
  endtask

  // Run one reconstruct with the current responder settings
  task automatic run_reconstruct(input logic [7:0] status, input string finish, input string what);
    string expected[$];
    events.delete();
    range_wipes.delete();
    push(cmd_word(C_RECONSTRUCT, 3'd0, 4'd0, 4'd0));
    pop_result(C_RECONSTRUCT, status, what);
    wait_quiet();
    reconstruct_sequence(expected, finish);
    expect_events(expected, what);
    expect_range_wipe(RECON_RESPONSE_LAST, 7, what);
  endtask

  // Reset the block and wait for the wipe that follows
  task automatic reset_block();
    rst_n <= 1'b0;
    lockstep_err <= 1'b0;
    keystream_err <= 1'b0;
    wait_cycles(3);
    rst_n <= 1'b1;
    wait_cycles(1);
    wait_quiet();
    check(!alert_fatal && !fatal, "reset clears the fatal alert");
  endtask

  // Run a command that ends with ERR_FAULT, with commands queued behind it. The result is
  // posted and kept, the fault cause and the fatal alert follow it, the zeroize discards the
  // queued commands only, and pushes are refused until the reset that ends the task. The
  // start lines must begin with the given ones, and only unit clears may follow.
  task automatic run_fault(input logic [31:0] word, input int unsigned queued,
                           input string expected[$], input string what,
                           input logic [31:0] cause = 32'h0004_0000);
    logic [31:0] data;
    int unsigned zeroizes_before;
    write_reg(A_INTR_STATE, 32'h7);
    write_reg(A_INTR_ENABLE, 32'h1);
    zeroizes_before = zeroize_starts;
    events.delete();
    push(word);
    for (int index = 0; index < queued; index++) begin
      push(cmd_word(C_DERIVE, 3'(index), 4'd7, 4'b0000));
    end
    wait_quiet();

    check(alert_fatal && fatal, {what, ": fatal alert"});
    check(zeroize_starts == zeroizes_before + 1, {what, ": one zeroize"});
    check(fatal_rise_cycle >= irq_rise_cycle, {what, ": fatal alert not before the result"});
    check(fatal_rise_cycle <= irq_rise_cycle + 4, $sformatf(
          "%s: fatal alert in cycle %0d, result shown in cycle %0d", what, fatal_rise_cycle,
          irq_rise_cycle));
    expect_reg(A_ALERT_CAUSE, cause, {what, ": ALERT_CAUSE"});
    expect_field(A_STATUS, 32'hE7F, 32'h810, {what, ": STATUS fatal, idle, one result"});
    expect_reg(A_DISCARDED, 32'(queued), {what, ": DISCARDED counts the queued commands only"});
    pop_result(word[3:0], R_ERR_FAULT, {what, ": result kept through the zeroize"});
    expect_reg(A_RESULT, 32'h0, {what, ": no other result"});
    push(cmd_word(C_LOCK, 3'd0, 4'd0, 4'd0), 1'b1);
    push(word, 1'b1);
    expect_field(A_STATUS, 32'hF, 32'h0, {what, ": pushes refused after the fault"});

    checks++;
    if (events.size() < expected.size() + 1) begin
      errors++;
      $error("%s: %0d start lines, expected %0d and the clears", what, events.size(),
             expected.size());
      foreach (events[i]) $display("  got      %0d: %s", i, events[i]);
      foreach (expected[i]) $display("  expected %0d: %s", i, expected[i]);
    end else begin
      foreach (expected[i]) begin
        check(events[i] == expected[i], $sformatf(
              "%s: line %0d is '%s', expected '%s'", what, i, events[i], expected[i]));
      end
      for (int i = expected.size(); i < events.size(); i++) begin
        check((events[i] == "clear") || (events[i] == "clear + wipe"), $sformatf(
              "%s: line %0d after the fault is '%s'", what, i, events[i]));
      end
    end
    reset_block();
  endtask

  // Reconstruct whose window is posted early at the end count: the start lines up to the
  // given one, then the root clear of the post
  task automatic window_fault(input int unsigned last_line, input string what,
                              input logic [31:0] cause = 32'h0004_0000);
    string expected[$];
    int unsigned busy_before;
    reconstruct_sequence(expected, "root_clear");
    expected = expected[0:last_line];
    if (last_line < 9) expected.push_back("root_clear");
    busy_before = busy_after_clear;
    window_length = 0;
    stage1_started <= 1'b0;
    run_fault(cmd_word(C_RECONSTRUCT, 3'd0, 4'd0, 4'd0), 0, expected, what, cause);
    check(window_length == window_ok, $sformatf("%s: window of %0d cycles", what, window_length));
    check(busy_after_clear == busy_before, {what, ": every unit idle after the clean step"});
    default_delays();
  endtask

  // Upset one bit of the window count in the cycle in which it holds the given value. The
  // window then ends when the upset count reaches the end count, so it is longer by the
  // bit's weight if the bit was set, and shorter by the weight, or ends at once, if it was
  // clear. The next stage end is off its count, so the result is ERR_FAULT.
  task automatic count_upset(input int unsigned bit_index, input int unsigned at_count);
    string what;
    int unsigned weight;
    int unsigned expected_length;
    int unsigned zeroizes_before;
    int unsigned polls;
    logic [31:0] count;
    what = $sformatf("reconstruct, window count bit %0d upset at count %0d", bit_index, at_count);
    weight = 1 << bit_index;
    if ((at_count & weight) != 0) begin
      expected_length = window_ok + weight;
    end else if (at_count + weight > stage_end[STAGE_CHECK]) begin
      expected_length = window_ok - (stage_end[STAGE_CHECK] - at_count);
    end else begin
      expected_length = window_ok - weight;
    end

    write_reg(A_INTR_STATE, 32'h7);
    write_reg(A_INTR_ENABLE, 32'h1);
    zeroizes_before = zeroize_starts;
    window_length = 0;
    push(cmd_word(C_RECONSTRUCT, 3'd0, 4'd0, 4'd0));
    polls = 0;
    do begin
      @(negedge clk);
      count = 32'(u_regs.u_dispatch.u_seq.u_window.count_r);
      polls++;
      if (polls > 4 * WINDOW_CYCLES + 10000) $fatal(1, "%s: count never reached", what);
    end while (!(u_regs.u_dispatch.u_seq.u_window.i_in_window && (count == at_count)));
    force u_regs.u_dispatch.u_seq.u_window.u_count.state_r = COUNT_W'(count ^ weight);
    #1;
    release u_regs.u_dispatch.u_seq.u_window.u_count.state_r;

    wait_quiet();
    check(alert_fatal && fatal, {what, ": fatal alert"});
    check(zeroize_starts == zeroizes_before + 1, {what, ": one zeroize"});
    pop_result(C_RECONSTRUCT, R_ERR_FAULT, what);
    check(window_length == expected_length, $sformatf(
          "%s: window of %0d cycles, expected %0d", what, window_length, expected_length));
    reset_block();
  endtask

  // Upset a decision code of the window check 100 cycles into stage 1, or raise the
  // lockstep or keystream flag 200 cycles into it, where only reset clears the flag
  typedef enum int unsigned {
    UPSET_NONE,
    UPSET_SCHEDULE_00,
    UPSET_SCHEDULE_11,
    UPSET_FAULT_00,
    UPSET_FAULT_11,
    UPSET_LOCKSTEP,
    UPSET_KEYSTREAM
  } upset_e;
  upset_e upset = UPSET_NONE;

  initial begin
    forever begin
      @(posedge clk);
      if ((upset != UPSET_NONE) && stage1_started) begin
        if (upset == UPSET_LOCKSTEP) begin
          wait_cycles(199);
          lockstep_err <= 1'b1;
        end else if (upset == UPSET_KEYSTREAM) begin
          wait_cycles(199);
          keystream_err <= 1'b1;
        end else begin
          wait_cycles(99);
          case (upset)
            UPSET_SCHEDULE_00: force u_regs.u_dispatch.u_seq.u_window.u_schedule_code.state_r = 2'b00;
            UPSET_SCHEDULE_11: force u_regs.u_dispatch.u_seq.u_window.u_schedule_code.state_r = 2'b11;
            UPSET_FAULT_00: force u_regs.u_dispatch.u_seq.u_window.u_fault_code.state_r = 2'b00;
            default: force u_regs.u_dispatch.u_seq.u_window.u_fault_code.state_r = 2'b11;
          endcase
          wait_cycles(1);
          release u_regs.u_dispatch.u_seq.u_window.u_schedule_code.state_r;
          release u_regs.u_dispatch.u_seq.u_window.u_fault_code.state_r;
        end
        upset = UPSET_NONE;
      end
    end
  end

  // Attest commands. ATTEST_OUT word w is the engine's output bits 511 - 32w down to
  // 480 - 32w, and MEASURE word i is bits 32i + 31 to 32i of M.
  task automatic set_out_pattern(input logic [31:0] base);
    for (int word = 0; word < ATTEST_OUT_WORDS; word++) begin
      pka_out[OUT_W-1-32*word-:32] = base + 32'(word);
    end
  endtask

  task automatic expect_attest_out(input logic [31:0] base, input logic zero, input string what);
    for (int word = 0; word < ATTEST_OUT_WORDS; word++) begin
      expect_reg(A_ATTEST_OUT0 + 12'(4 * word), zero ? 32'h0 : base + 32'(word), $sformatf(
                 "%s: ATTEST_OUT%0d", what, word));
    end
  endtask

  task automatic expect_measure(input logic [MEASURE_W-1:0] value, input string what);
    for (int word = 0; word < MEASURE_WORDS; word++) begin
      expect_reg(A_MEASURE0 + 12'(4 * word), value[32*word+:32], $sformatf(
                 "%s: MEASURE%0d", what, word));
    end
  endtask

  function automatic void attest_sequence(ref string expected[$], input logic sign);
    expected = {
      "kseed",
      "pka PKA_DRAW",
      "kc KM_XOF KC_VAULT KD_NONE + root + pka PH_D1",
      "kc KM_XOF KC_VAULT KD_NONE + root + pka PH_D2"
    };
    if (sign) begin
      expected.push_back("kc KM_HASH KC_PKA KD_NONE + pka PH_E");
      expected.push_back("kc KM_XOF KC_VAULT KD_NONE + root + pka PH_K1");
      expected.push_back("kc KM_XOF KC_VAULT KD_NONE + root + pka PH_K2");
    end
    expected.push_back("pka PKA_RUN + kclear");
    expected.push_back("clear");
  endfunction

  // Cycles from the engine's last draw to the post, and ATTEST_OUT while a command runs
  int unsigned draw_done_cycle = 0;
  int unsigned attest_out_busy_cycles = 0;
  logic attest_running;

  assign attest_running = u_regs.u_dispatch.cmd_active_r &&
      (u_regs.u_dispatch.cmd_r.opcode inside {OP_ATTEST_KEY, OP_ATTEST_SIGN}) &&
      !u_regs.u_dispatch.state_r[igp_dispatch_pkg::S_POST];

  always @(posedge clk) begin
    if (rst_n && pka_done && (pka_step == PKA_DRAW)) draw_done_cycle <= cycle;
    if (rst_n && attest_running && (u_regs.attest_out_r != '0) &&
        !u_regs.u_dispatch.o_cmd_pop) begin
      attest_out_busy_cycles <= attest_out_busy_cycles + 1;
    end
  end

  // Run one ATTEST_KEY or ATTEST_SIGN to its result and check its starts, its wipe, its
  // output and its latency from the last draw to the post
  task automatic run_attest(input logic sign, input logic [7:0] status, input logic [31:0] base,
                            input string what, output int unsigned latency);
    string expected[$];
    events.delete();
    range_wipes.delete();
    set_out_pattern(base);
    push(cmd_word(sign ? C_ATTEST_SIGN : C_ATTEST_KEY, 3'd0, 4'd0, 4'd0));
    pop_result(sign ? C_ATTEST_SIGN : C_ATTEST_KEY, status, what);
    latency = result_push_cycle - draw_done_cycle;
    wait_quiet();
    attest_sequence(expected, sign);
    expect_events(expected, what);
    checks++;
    if ((range_wipes.size() != 1) ||
        (range_wipes[0] != $sformatf("rows 0 to 255 at start line %0d", expected.size() - 1))) begin
      errors++;
      $error("%s: %0d ranged wipes, expected rows 0 to 255 before the clear", what,
             range_wipes.size());
      foreach (range_wipes[i]) $display("  got %s", range_wipes[i]);
    end
    expect_attest_out(base, status != R_OK, what);
  endtask

  // An attest command that ends with ERR_FAULT: the result, the fault cause and a zeroize,
  // and nothing in ATTEST_OUT at any time
  task automatic attest_fault(input logic sign, input string what);
    string expected[$];
    int unsigned zeroizes_before;
    int unsigned out_cycles_before;
    zeroizes_before = zeroize_starts;
    out_cycles_before = attest_out_busy_cycles;
    events.delete();
    push(cmd_word(sign ? C_ATTEST_SIGN : C_ATTEST_KEY, 3'd0, 4'd0, 4'd0));
    wait_quiet();
    check(alert_fatal && fatal, {what, ": fatal alert"});
    check(zeroize_starts == zeroizes_before + 1, {what, ": one zeroize"});
    expect_reg(A_ALERT_CAUSE, 32'h0004_0000, {what, ": ALERT_CAUSE.fault"});
    pop_result(sign ? C_ATTEST_SIGN : C_ATTEST_KEY, R_ERR_FAULT, what);
    check(u_regs.attest_out_r == '0, {what, ": ATTEST_OUT never loaded"});
    check(attest_out_busy_cycles == out_cycles_before, {what, ": ATTEST_OUT zero throughout"});
    attest_sequence(expected, sign);
    expected.delete(expected.size() - 1);
    checks++;
    if (events.size() < expected.size()) begin
      errors++;
      $error("%s: %0d start lines, expected %0d", what, events.size(), expected.size());
    end else begin
      foreach (expected[i]) begin
        check(events[i] == expected[i], $sformatf(
              "%s: line %0d is '%s', expected '%s'", what, i, events[i], expected[i]));
      end
      for (int i = expected.size(); i < events.size(); i++) begin
        check(events[i] == "clear", $sformatf("%s: line %0d after the fault is '%s'", what, i,
                                              events[i]));
      end
    end
    reset_block();
    default_delays();
  endtask

  // Test sequence
  initial begin
    logic [31:0] data;
    logic err;
    string expected[$];
    int unsigned release_cycle;
    int unsigned edges_before;
    int unsigned window_decode;
    int unsigned window_tag;
    int unsigned clear_ok;
    int unsigned count_before;
    int unsigned lockstep_cycle;
    int unsigned keystream_cycle;
    int unsigned clears_before;
    int unsigned push_cycle;
    int unsigned clear_cycle;
    int unsigned polls;
    int unsigned zeroize_cycle;
    logic same_cycle_seen;

    $display("tb_igp_regs: start");
    stage_end = '{
        u_regs.u_dispatch.u_seq.u_window.PASS1_END,
        u_regs.u_dispatch.u_seq.u_window.GMD1_END,
        u_regs.u_dispatch.u_seq.u_window.PASS2_END,
        u_regs.u_dispatch.u_seq.u_window.GMD2_END,
        u_regs.u_dispatch.u_seq.u_window.KDF_END,
        u_regs.u_dispatch.u_seq.u_window.HMAC_END,
        u_regs.u_dispatch.u_seq.u_window.CHECK_END
    };
    rebuild_end = u_regs.u_dispatch.u_seq.u_window.REBUILD_END;
    $display("window stage ends at counts %0d, %0d, %0d, %0d, %0d, %0d and %0d, rebuild end at %0d",
             stage_end[STAGE_PASS1], stage_end[STAGE_GMD1], stage_end[STAGE_PASS2],
             stage_end[STAGE_GMD2], stage_end[STAGE_KDF], stage_end[STAGE_HMAC],
             stage_end[STAGE_CHECK], rebuild_end);
    schedule_delays();

    // An access started in reset waits and completes after reset
    $display("phase: reset and reset values");
    wait_cycles(3);
    fork
      begin
        apb(1'b0, A_ID, 32'h0, 4'h0, 3'b001, data, err);
      end
      begin
        wait_cycles(4);
        rst_n <= 1'b1;
        release_cycle = cycle + 1;
      end
    join
    check_eq(data, 32'h49475001, "ID read started in reset");
    check(!err, "no error on the access started in reset");
    check(last_wait > 2, "access started in reset waited for reset to end");
    check_eq(last_ready_cycle, release_cycle + 1, "ready in the second cycle after reset");

    // Reset values from the register table
    for (int index = 0; index < NUM_REGS; index++) begin
      expect_reg(RESET_ADDR[index], RESET_VALUE[index], $sformatf(
                 "reset value of %03h", RESET_ADDR[index]));
    end
    check(
        cfg.bus_retry == 4'd3 && cfg.pwr_timeout == 16'd1000 && cfg.pwr_settle == 16'd64 &&
          cfg.pwr_off == 16'd256 && cfg.health_hw_min == 13'd1284 &&
          cfg.health_hw_max == 13'd1724 && cfg.health_stuck == 8'd1 && cfg.nvm_base == '0 &&
          cfg.age_enable == 1'b1 && cfg.age_dwell == 16'd0,
        "configuration outputs at reset");
    check(
        !cfg.ro_source && cfg.ro_gate == 4'd12 && cfg.ro_class0_max == 13'd300 &&
          cfg.ro_t1 == 16'd123 && cfg.ro_t2 == 16'd301 && cfg.ro_t3 == 16'd684 &&
          cfg.ro_window_min == 20'h10000 && cfg.ro_window_max == 20'h80000,
        "RO configuration outputs at reset");
    check(!irq && !alert_fatal && !alert_recov, "interrupt and alerts low after reset");
    expect_measure('0, "MEASURE reset value");
    expect_attest_out(32'h0, 1'b1, "ATTEST_OUT reset value");
    wait_quiet();

    // The register clock stops while nothing is pending
    wait_cycles(4);
    edges_before = regs_edges;
    wait_cycles(20);
    check(regs_edges == edges_before, "register clock stopped while idle");
    check(!cg_en[CG_REGS], "register clock enable low while idle");

    // No APB input reaches an APB output within a cycle
    $display("phase: APB outputs from registers");
    write_reg(A_LABEL0 + 12'h004, 32'h5A5A_0F0F);
    glitch_access(1'b0, A_ID, 32'h0, A_LABEL0 + 12'h004, 32'h4947_5001);
    glitch_access(1'b0, A_LABEL0 + 12'h004, 32'h0, A_ID, 32'h5A5A_0F0F);
    glitch_access(1'b0, A_PWR_SETTLE, 32'h0, 12'h050, 32'd64);
    glitch_access(1'b1, A_LABEL0 + 12'h008, 32'h1234_8765, A_ID, 32'h0);
    expect_reg(A_LABEL0 + 12'h008, 32'h1234_8765, "glitched write lands");
    write_reg(A_LABEL0 + 12'h004, 32'h0);
    write_reg(A_LABEL0 + 12'h008, 32'h0);
    wait_quiet();

    $display("phase: register access rules");
    // Byte strobes on read-write registers
    write_reg(A_NVM_BASE, 32'hFFFF_FFFF, 1'b0, 4'b0101);
    expect_reg(A_NVM_BASE, 32'h00FF_00C0, "NVM_BASE bytes 0 and 2, bits 5:0 read zero");
    write_reg(A_NVM_BASE, 32'h1234_5678);
    expect_reg(A_NVM_BASE, 32'h1234_5640, "NVM_BASE full write");
    check(cfg.nvm_base == 26'(32'h1234_5640 >> 6), "configuration output follows NVM_BASE");
    write_reg(A_LABEL0 + 12'h00C, 32'hA1B2_C3D4, 1'b0, 4'b1000);
    expect_reg(A_LABEL0 + 12'h00C, 32'hA100_0000, "LABEL3 top byte only");
    write_reg(A_HEALTH_HW, 32'hFFFF_FFFF, 1'b0, 4'b0010);
    expect_reg(A_HEALTH_HW, 32'h06BC_1F04, "HEALTH_HW byte 1 only");
    write_reg(A_HEALTH_HW, 32'h06BC_0504);
    write_reg(A_HEALTH_STUCK, 32'hFFFF_FFA5, 1'b0, 4'b1110);
    expect_reg(A_HEALTH_STUCK, 32'h0000_0001, "HEALTH_STUCK without byte 0 strobe");
    write_reg(A_HEALTH_STUCK, 32'hFFFF_FFA5);
    expect_reg(A_HEALTH_STUCK, 32'h0000_00A5, "HEALTH_STUCK bits 7:0 only");
    check(cfg.health_stuck == 8'hA5, "configuration output follows HEALTH_STUCK");
    write_reg(A_HEALTH_STUCK, 32'h0000_0001);
    write_reg(A_INTR_ENABLE, 32'h7, 1'b0, 4'b1110);
    expect_reg(A_INTR_ENABLE, 32'h0, "INTR_ENABLE without byte 0 strobe");

    // AGE_CTRL: [0] enable, [31:16] dwell, the other bits read zero
    write_reg(A_AGE_CTRL, 32'hFFFF_FFFF);
    expect_reg(A_AGE_CTRL, 32'hFFFF_0001, "AGE_CTRL all ones, unlisted bits read zero");
    check(cfg.age_enable && (cfg.age_dwell == 16'hFFFF), "configuration outputs follow AGE_CTRL");
    write_reg(A_AGE_CTRL, 32'h0000_0000);
    expect_reg(A_AGE_CTRL, 32'h0000_0000, "AGE_CTRL cleared");
    check(!cfg.age_enable && (cfg.age_dwell == 16'h0000),
          "configuration outputs follow AGE_CTRL clear");
    write_reg(A_AGE_CTRL, 32'hABCD_FFFF, 1'b0, 4'b0100);
    expect_reg(A_AGE_CTRL, 32'h00CD_0000, "AGE_CTRL byte 2 only");
    write_reg(A_AGE_CTRL, 32'h12FF_FF01, 1'b0, 4'b1001);
    expect_reg(A_AGE_CTRL, 32'h12CD_0001, "AGE_CTRL bytes 3 and 0");
    write_reg(A_AGE_CTRL, 32'hFFFF_FFFE, 1'b0, 4'b0010);
    expect_reg(A_AGE_CTRL, 32'h12CD_0001, "AGE_CTRL byte 1 holds no field");
    write_reg(A_AGE_CTRL, 32'h0000_0000, 1'b0, 4'b0001);
    expect_reg(A_AGE_CTRL, 32'h12CD_0000, "AGE_CTRL byte 0 clears enable only");
    check(!cfg.age_enable && (cfg.age_dwell == 16'h12CD),
          "configuration outputs after byte writes");
    write_reg(A_AGE_CTRL, 32'h0000_0001);
    expect_reg(A_AGE_CTRL, 32'h0000_0001, "AGE_CTRL back to its reset value");

    // Power and retry registers: all ones, unlisted bits read zero
    write_reg(A_BUS_RETRY, 32'hFFFF_FFFF);
    write_reg(A_PWR_TIMEOUT, 32'hFFFF_FFFF);
    write_reg(A_PWR_SETTLE, 32'hFFFF_FFFF);
    write_reg(A_PWR_OFF, 32'hFFFF_FFFF);
    expect_reg(A_BUS_RETRY, 32'h0000_000F, "BUS_RETRY all ones, bits 31:4 read zero");
    expect_reg(A_PWR_TIMEOUT, 32'h0000_FFFF, "PWR_TIMEOUT all ones, bits 31:16 read zero");
    expect_reg(A_PWR_SETTLE, 32'h0000_FFFF, "PWR_SETTLE all ones, bits 31:16 read zero");
    expect_reg(A_PWR_OFF, 32'h0000_FFFF, "PWR_OFF all ones, bits 31:16 read zero");
    check(
        (cfg.bus_retry == 4'hF) && (cfg.pwr_timeout == 16'hFFFF) &&
          (cfg.pwr_settle == 16'hFFFF) && (cfg.pwr_off == 16'hFFFF),
        "configuration outputs follow the power and retry registers at all ones");

    // Single byte strobes keep the other byte
    write_reg(A_BUS_RETRY, 32'h0000_0000, 1'b0, 4'b1110);
    expect_reg(A_BUS_RETRY, 32'h0000_000F, "BUS_RETRY without byte 0 strobe");
    write_reg(A_BUS_RETRY, 32'hFFFF_FFF5, 1'b0, 4'b0001);
    expect_reg(A_BUS_RETRY, 32'h0000_0005, "BUS_RETRY byte 0 only");
    power_byte_strobes(A_PWR_TIMEOUT, "PWR_TIMEOUT");
    power_byte_strobes(A_PWR_SETTLE, "PWR_SETTLE");
    power_byte_strobes(A_PWR_OFF, "PWR_OFF");
    check(
        (cfg.bus_retry == 4'h5) && (cfg.pwr_timeout == 16'h5A3C) &&
          (cfg.pwr_settle == 16'h5A3C) && (cfg.pwr_off == 16'h5A3C),
        "configuration outputs after byte writes of the power and retry registers");

    // Full writes of zero
    write_reg(A_BUS_RETRY, 32'h0000_0000);
    write_reg(A_PWR_TIMEOUT, 32'h0000_0000);
    write_reg(A_PWR_SETTLE, 32'h0000_0000);
    write_reg(A_PWR_OFF, 32'h0000_0000);
    expect_reg(A_BUS_RETRY, 32'h0000_0000, "BUS_RETRY cleared");
    expect_reg(A_PWR_TIMEOUT, 32'h0000_0000, "PWR_TIMEOUT cleared");
    expect_reg(A_PWR_SETTLE, 32'h0000_0000, "PWR_SETTLE cleared");
    expect_reg(A_PWR_OFF, 32'h0000_0000, "PWR_OFF cleared");
    check(
        (cfg.bus_retry == 4'h0) && (cfg.pwr_timeout == 16'h0000) &&
          (cfg.pwr_settle == 16'h0000) && (cfg.pwr_off == 16'h0000),
        "configuration outputs follow the power and retry registers cleared");

    // Restore the reset values
    write_reg(A_BUS_RETRY, 32'd3);
    write_reg(A_PWR_TIMEOUT, 32'd1000);
    write_reg(A_PWR_SETTLE, 32'd64);
    write_reg(A_PWR_OFF, 32'd256);
    expect_reg(A_BUS_RETRY, 32'd3, "BUS_RETRY back to its reset value");
    expect_reg(A_PWR_TIMEOUT, 32'd1000, "PWR_TIMEOUT back to its reset value");
    expect_reg(A_PWR_SETTLE, 32'd64, "PWR_SETTLE back to its reset value");
    expect_reg(A_PWR_OFF, 32'd256, "PWR_OFF back to its reset value");
    check(
        (cfg.bus_retry == 4'd3) && (cfg.pwr_timeout == 16'd1000) && (cfg.pwr_settle == 16'd64) &&
          (cfg.pwr_off == 16'd256),
        "configuration outputs back to the reset values");

    $display("phase: RO registers");
    // All ones where the gate allows it, unlisted bits read zero
    write_reg(A_RO_CTRL, 32'hFFFF_FBFF);
    expect_reg(A_RO_CTRL, 32'hFFFF_FBFF & RO_CTRL_BITS, "RO_CTRL with gate 11, unlisted bits zero");
    check(cfg.ro_source && (cfg.ro_gate == 4'd11) && (cfg.ro_class0_max == 13'h1FFF),
          "configuration outputs follow RO_CTRL");
    write_reg(A_RO_THRESH_LO, 32'hFFFF_FFFF);
    expect_reg(A_RO_THRESH_LO, RO_THRESH_LO_BITS, "RO_THRESH_LO all ones");
    write_reg(A_RO_THRESH_HI, 32'hFFFF_FFFF);
    expect_reg(A_RO_THRESH_HI, RO_THRESH_HI_BITS, "RO_THRESH_HI all ones, bits 31:16 read zero");
    write_reg(A_RO_WINDOW_MIN, 32'hFFFF_FFFF);
    expect_reg(A_RO_WINDOW_MIN, RO_WINDOW_BITS, "RO_WINDOW_MIN all ones, bits 31:20 read zero");
    write_reg(A_RO_WINDOW_MAX, 32'hFFFF_FFFF);
    expect_reg(A_RO_WINDOW_MAX, RO_WINDOW_BITS, "RO_WINDOW_MAX all ones, bits 31:20 read zero");
    check(
        (cfg.ro_t1 == 16'hFFFF) && (cfg.ro_t2 == 16'hFFFF) && (cfg.ro_t3 == 16'hFFFF) &&
          (cfg.ro_window_min == 20'hFFFFF) && (cfg.ro_window_max == 20'hFFFFF),
        "configuration outputs follow the RO thresholds and window");

    // Distinct values in every field
    write_reg(A_RO_CTRL, 32'h1234_0A00);
    expect_reg(A_RO_CTRL, 32'h1234_0A00, "RO_CTRL class0_max 0x1234, gate 10, source 0");
    check(!cfg.ro_source && (cfg.ro_gate == 4'd10) && (cfg.ro_class0_max == 13'h1234),
          "configuration outputs follow RO_CTRL fields");
    write_reg(A_RO_THRESH_LO, 32'h89AB_4567);
    write_reg(A_RO_THRESH_HI, 32'h5555_CDEF);
    write_reg(A_RO_WINDOW_MIN, 32'h7654_3210);
    write_reg(A_RO_WINDOW_MAX, 32'h0ABC_DEF0);
    wait_cycles(1);
    check(
        (cfg.ro_t1 == 16'h4567) && (cfg.ro_t2 == 16'h89AB) && (cfg.ro_t3 == 16'hCDEF) &&
          (cfg.ro_window_min == 20'h43210) && (cfg.ro_window_max == 20'hCDEF0),
        "configuration outputs follow RO field values");

    // Byte strobes, one byte at a time
    write_reg(A_RO_THRESH_LO, 32'h1122_3344, 1'b0, 4'b0100);
    expect_reg(A_RO_THRESH_LO, 32'h8922_4567, "RO_THRESH_LO byte 2 only");
    write_reg(A_RO_THRESH_LO, 32'hAA00_00BB, 1'b0, 4'b1001);
    expect_reg(A_RO_THRESH_LO, 32'hAA22_45BB, "RO_THRESH_LO bytes 3 and 0");
    write_reg(A_RO_THRESH_HI, 32'h0000_77FF, 1'b0, 4'b1110);
    expect_reg(A_RO_THRESH_HI, 32'h0000_77EF, "RO_THRESH_HI without byte 0 strobe");
    write_reg(A_RO_WINDOW_MIN, 32'h00FF_FFFF, 1'b0, 4'b0100);
    expect_reg(A_RO_WINDOW_MIN, 32'h000F_3210, "RO_WINDOW_MIN byte 2 holds bits 19:16 only");
    write_reg(A_RO_WINDOW_MAX, 32'hFFFF_FF00, 1'b0, 4'b1011);
    expect_reg(A_RO_WINDOW_MAX, 32'h000C_FF00, "RO_WINDOW_MAX without byte 2 strobe");
    write_reg(A_RO_CTRL, 32'hFFFF_FFFF, 1'b0, 4'b0001);
    expect_reg(A_RO_CTRL, 32'h1234_0A01, "RO_CTRL byte 0 sets source only");
    write_reg(A_RO_CTRL, 32'h00AB_0000, 1'b0, 4'b0100);
    expect_reg(A_RO_CTRL, 32'h12AB_0A01, "RO_CTRL byte 2, class0_max bits 23:16");
    write_reg(A_RO_CTRL, 32'hFF00_0000, 1'b0, 4'b1000);
    expect_reg(A_RO_CTRL, 32'h1FAB_0A01, "RO_CTRL byte 3, class0_max bits 28:24 only");
    write_reg(A_RO_CTRL, 32'h0000_0C00, 1'b0, 4'b0010);
    expect_reg(A_RO_CTRL, 32'h1FAB_0C01, "RO_CTRL byte 1, gate 12");
    check(cfg.ro_source && (cfg.ro_gate == 4'd12) && (cfg.ro_class0_max == 13'h1FAB),
          "configuration outputs after RO_CTRL byte writes");

    // A gate outside 10 to 12 after the strobes is refused and changes nothing
    for (int gate = 0; gate < 16; gate++) begin
      logic refused;
      refused = (gate < 10) || (gate > 12);
      write_reg(A_RO_CTRL, {3'b000, 13'h0111, 4'h0, 4'(gate), 8'h00}, refused);
      if (refused) begin
        expect_reg(A_RO_CTRL, 32'h1FAB_0C01, $sformatf("RO_CTRL unchanged by gate %0d", gate));
        check(cfg.ro_source && (cfg.ro_gate == 4'd12) && (cfg.ro_class0_max == 13'h1FAB),
              $sformatf("configuration outputs unchanged by gate %0d", gate));
      end else begin
        expect_reg(A_RO_CTRL, {3'b000, 13'h0111, 4'h0, 4'(gate), 8'h00}, $sformatf(
                   "RO_CTRL takes gate %0d", gate));
        write_reg(A_RO_CTRL, 32'h1FAB_0C01);
      end
    end
    // Only the strobed gate byte counts
    write_reg(A_RO_CTRL, 32'h0000_0F00, 1'b1, 4'b0010);
    write_reg(A_RO_CTRL, 32'h0000_0901, 1'b1, 4'b0011);
    expect_reg(A_RO_CTRL, 32'h1FAB_0C01, "RO_CTRL unchanged by refused byte writes");
    write_reg(A_RO_CTRL, 32'h0042_0F00, 1'b0, 4'b1101);
    expect_reg(A_RO_CTRL, 32'h0042_0C00, "gate outside the range in an unstrobed byte");
    write_reg(A_RO_CTRL, 32'h0000_0B00, 1'b0, 4'b0010);
    expect_reg(A_RO_CTRL, 32'h0042_0B00, "gate 11 through its byte");
    write_reg(A_RO_CTRL, 32'hFFFF_F0FF, 1'b1);
    expect_reg(A_RO_CTRL, 32'h0042_0B00, "RO_CTRL unchanged by a gate of zero");
    write_reg(A_RO_CTRL, 32'h0000_0D00, 1'b1, 4'b0010, 3'b000);
    expect_reg(A_RO_CTRL, 32'h0042_0B00, "unprivileged RO_CTRL write ignored");

    // Back to the reset values
    write_reg(A_RO_CTRL, RO_CTRL_DEFAULT);
    write_reg(A_RO_THRESH_LO, 32'h012D_007B);
    write_reg(A_RO_THRESH_HI, 32'h0000_02AC);
    write_reg(A_RO_WINDOW_MIN, 32'h0001_0000);
    write_reg(A_RO_WINDOW_MAX, 32'h0008_0000);
    for (int index = NUM_REGS - 5; index < NUM_REGS; index++) begin
      expect_reg(RESET_ADDR[index], RESET_VALUE[index], $sformatf(
                 "%03h back to its reset value", RESET_ADDR[index]));
    end

    // Unprivileged accesses fail and change nothing
    write_reg(A_INTR_ENABLE, 32'h7, 1'b1, 4'hf, 3'b000);
    expect_reg(A_INTR_ENABLE, 32'h0, "unprivileged write ignored");
    read_reg(A_ID, data, 1'b1, 3'b010);
    check_eq(data, 32'h0, "unprivileged read returns zero");
    write_reg(A_CMD, cmd_word(C_LOCK, 3'd0, 4'd0, 4'd0), 1'b1, 4'hf, 3'b110);
    expect_reg(A_STATUS, 32'h0, "no push from an unprivileged write");

    // Unmapped addresses
    read_reg(12'h054, data, 1'b1);
    check_eq(data, 32'h0, "unmapped read returns zero");
    read_reg(12'h058, data, 1'b1);
    read_reg(12'h05C, data, 1'b1);
    read_reg(12'h094, data, 1'b1);
    read_reg(12'h09C, data, 1'b1);
    check_eq(data, 32'h0, "unmapped read above the RO registers returns zero");
    read_reg(12'h100, data, 1'b1);
    check_eq(data, 32'h0, "unmapped read above ATTEST_OUT returns zero");
    read_reg(12'hFFC, data, 1'b1);
    write_reg(12'h094, 32'hFFFF_FFFF, 1'b1);
    write_reg(12'h054, 32'hFFFF_FFFF, 1'b1);
    write_reg(12'h100, 32'hFFFF_FFFF, 1'b1);

    // Read-only registers ignore writes without an error
    write_reg(A_ID, 32'h0);
    write_reg(A_STATUS, 32'hFFFF_FFFF);
    write_reg(A_DISCARDED, 32'h7);
    expect_reg(A_ID, 32'h49475001, "ID unchanged by a write");
    expect_reg(A_DISCARDED, 32'h0, "DISCARDED unchanged by a write");
    for (int word = 0; word < MEASURE_WORDS; word++) begin
      write_reg(A_MEASURE0 + 12'(4 * word), 32'hFFFF_FFFF);
    end
    for (int word = 0; word < ATTEST_OUT_WORDS; word++) begin
      write_reg(A_ATTEST_OUT0 + 12'(4 * word), 32'hFFFF_FFFF);
    end
    expect_measure('0, "MEASURE unchanged by writes");
    expect_attest_out(32'h0, 1'b1, "ATTEST_OUT unchanged by writes");

    // Partial strobes on CMD and ZEROIZE
    write_reg(A_CMD, cmd_word(C_LOCK, 3'd0, 4'd0, 4'd0), 1'b1, 4'b0111);
    write_reg(A_ZEROIZE, 32'h1, 1'b1, 4'b0001);
    check(zeroize_reqs == 0 && zeroize_starts == 0, "no zeroize from a partial write");

    // Refused pushes: opcode and parent
    push(cmd_word(4'd0, 3'd0, 4'd0, 4'd0), 1'b1);
    push(cmd_word(4'd8, 3'd0, 4'd0, 4'd0), 1'b1);
    push(cmd_word(4'd15, 3'd0, 4'd0, 4'd0), 1'b1);
    push(cmd_word(C_DERIVE, 3'd1, 4'd9, 4'd0), 1'b1);
    push(cmd_word(C_DERIVE, 3'd1, 4'd15, 4'd0), 1'b1);
    expect_reg(A_STATUS, 32'h0, "refused pushes leave the queue empty");

    // Interrupt test, level interrupt and write-1-to-clear
    write_reg(A_INTR_TEST, 32'h7);
    expect_reg(A_INTR_STATE, 32'h7, "INTR_TEST sets every bit");
    check(!irq, "no interrupt while disabled");
    write_reg(A_INTR_ENABLE, 32'h2);
    wait_cycles(1);
    check(irq, "interrupt follows state and enable");
    write_reg(A_INTR_STATE, 32'h5);
    expect_reg(A_INTR_STATE, 32'h2, "write 1 clears only the written bits");
    write_reg(A_INTR_STATE, 32'h2);
    wait_cycles(1);
    check(!irq, "interrupt low after clear");
    write_reg(A_INTR_ENABLE, 32'h0);

    // Recoverable alerts: cause, new-cause interrupt and clear
    @(posedge clk);
    recov_event <= 4'b0100;
    @(posedge clk);
    recov_event <= 4'b0000;
    wait_cycles(2);
    check(alert_recov, "recoverable alert raised");
    expect_reg(A_ALERT_CAUSE, 32'h4, "ALERT_CAUSE bus");
    expect_reg(A_INTR_STATE, 32'h4, "INTR_STATE alert");
    write_reg(A_INTR_STATE, 32'h4);
    // A cause still asserted wins over its clear
    @(posedge clk);
    recov_event <= 4'b0100;
    write_reg(A_ALERT_CLEAR, 32'h4);
    recov_event <= 4'b0000;
    expect_reg(A_ALERT_CAUSE, 32'h4, "cause set during its clear stays set");
    expect_reg(A_INTR_STATE, 32'h0, "no new-cause interrupt for a cause already set");
    write_reg(A_ALERT_CLEAR, 32'hF);
    expect_reg(A_ALERT_CAUSE, 32'h0, "ALERT_CLEAR clears the cause");
    check(!alert_recov, "recoverable alert low after clear");

    $display("phase: enroll");
    default_delays();
    events.delete();
    range_wipes.delete();
    push(cmd_word(C_ENROLL, 3'd5, 4'd15, 4'd15));
    expect_field(A_STATUS, 32'h1, 32'h1, "STATUS.busy while enrolling");
    write_reg(A_PWR_TIMEOUT, 32'd5, 1'b1);
    expect_reg(A_PWR_TIMEOUT, 32'd1000, "configuration write refused while busy");
    write_reg(A_AGE_CTRL, 32'h0040_0000, 1'b1);
    write_reg(A_AGE_CTRL, 32'h0000_0000, 1'b1, 4'b0001);
    expect_reg(A_AGE_CTRL, 32'h0000_0001, "AGE_CTRL write refused while busy");
    check(cfg.age_enable && (cfg.age_dwell == 16'd0), "configuration outputs hold while busy");
    write_reg(A_RO_CTRL, RO_CTRL_SOURCE_RO, 1'b1);
    write_reg(A_RO_CTRL, 32'h0000_0B00, 1'b1, 4'b0010);
    write_reg(A_RO_CTRL, 32'h0000_0F00, 1'b1, 4'b0010);
    write_reg(A_RO_THRESH_LO, 32'h0001_0001, 1'b1);
    write_reg(A_RO_THRESH_HI, 32'h0000_0001, 1'b1, 4'b0001);
    write_reg(A_RO_WINDOW_MIN, 32'h0000_0001, 1'b1);
    write_reg(A_RO_WINDOW_MAX, 32'h0000_0001, 1'b1, 4'b0100);
    for (int index = NUM_REGS - 5; index < NUM_REGS; index++) begin
      expect_reg(RESET_ADDR[index], RESET_VALUE[index], $sformatf(
                 "%03h write refused while busy", RESET_ADDR[index]));
    end
    check(!cfg.ro_source && (cfg.ro_gate == 4'd12) && (cfg.ro_t1 == 16'd123),
          "RO configuration outputs hold while busy");
    write_reg(A_LABEL0, 32'h1111_2222);
    expect_reg(A_LABEL0, 32'h1111_2222, "label write accepted while busy");
    pop_result(C_ENROLL, R_OK, "enroll result");
    wait_quiet();
    enroll_sequence(expected);
    expect_events(expected, "enroll start sequence");
    expect_range_wipe(ENROLL_RESPONSE_LAST, READOUTS + 4, "enroll response wipe");
    write_reg(A_PWR_TIMEOUT, 32'd1234);
    expect_reg(A_PWR_TIMEOUT, 32'd1234, "configuration write accepted when idle");
    check(cfg.pwr_timeout == 16'd1234, "configuration output follows PWR_TIMEOUT");
    write_reg(A_AGE_CTRL, 32'h0040_0000);
    expect_reg(A_AGE_CTRL, 32'h0040_0000, "AGE_CTRL write accepted when idle");
    check(!cfg.age_enable && (cfg.age_dwell == 16'h0040), "configuration outputs follow AGE_CTRL");
    write_reg(A_AGE_CTRL, 32'h0000_0001);

    $display("phase: RO enroll and reconstruct");
    write_reg(A_RO_CTRL, RO_CTRL_SOURCE_RO);
    wait_cycles(1);
    check(cfg.ro_source, "source RO selected");
    default_delays();
    events.delete();
    push(cmd_word(C_ENROLL, 3'd0, 4'd0, 4'd0));
    write_reg(A_RO_CTRL, RO_CTRL_DEFAULT, 1'b1);
    wait_cycles(1);
    check(cfg.ro_source, "source held while the RO enroll runs");
    pop_result(C_ENROLL, R_OK, "RO enroll result");
    wait_quiet();
    expected = {
      "enc ENC_DRAW",
      "seed",
      "kseed",
      "puf stream + enroll first",
      "enroll majority + kc KM_KDF KC_ENROLL KD_NONE",
      "hlp HLP_HEADER",
      "hlp HLP_DIGEST + kc KM_DIGEST KC_HELPER KD_NONE",
      "kc KM_HMAC KC_HELPER KD_NONE",
      "hlp HLP_TAG_WRITE",
      "hlp HLP_STORE",
      "clear + wipe"
    };
    expect_events(expected, "RO enroll: one readout, then the majority");

    // The majority waits for both the readout and the accumulate pass, whichever ends last
    puf_delay = 60;
    enroll_delay = 5;
    events.delete();
    push(cmd_word(C_ENROLL, 3'd0, 4'd0, 4'd0));
    pop_result(C_ENROLL, R_OK, "RO enroll with a slow readout");
    wait_quiet();
    expect_events(expected, "RO enroll with a slow readout");
    puf_delay = 5;
    enroll_delay = 60;
    events.delete();
    push(cmd_word(C_ENROLL, 3'd0, 4'd0, 4'd0));
    pop_result(C_ENROLL, R_OK, "RO enroll with a slow accumulate pass");
    wait_quiet();
    expect_events(expected, "RO enroll with a slow accumulate pass");
    default_delays();

    // A failing RO readout ends the enroll before the majority
    events.delete();
    puf_fail_at   = puf_starts + 1;
    puf_fail_code = UNIT_HEALTH;
    push(cmd_word(C_ENROLL, 3'd0, 4'd0, 4'd0));
    pop_result(C_ENROLL, R_ERR_HEALTH, "RO enroll, health failure");
    wait_quiet();
    expected = {"enc ENC_DRAW", "seed", "kseed", "puf stream + enroll first", "clear + wipe"};
    expect_events(expected, "RO enroll stops at its readout");
    default_delays();

    // The reconstruct sequence does not depend on the source
    write_reg(A_INTR_STATE, 32'h7);
    run_reconstruct(R_OK, "root_promote", "RO reconstruct");
    write_reg(A_INTR_STATE, 32'h7);
    write_reg(A_RO_CTRL, RO_CTRL_DEFAULT);
    wait_cycles(1);
    check(!cfg.ro_source, "source back to the PUF SRAM");
    events.delete();
    range_wipes.delete();
    push(cmd_word(C_ENROLL, 3'd0, 4'd0, 4'd0));
    pop_result(C_ENROLL, R_OK, "SRAM enroll after the RO commands");
    wait_quiet();
    enroll_sequence(expected);
    expect_events(expected, "SRAM enroll after the RO commands");
    expect_range_wipe(ENROLL_RESPONSE_LAST, READOUTS + 4, "SRAM enroll after the RO commands");

    $display("phase: reconstruct and the timed window");
    write_reg(A_INTR_STATE, 32'h7);
    write_reg(A_INTR_ENABLE, 32'h1);
    default_delays();
    run_reconstruct(R_OK, "root_promote", "reconstruct OK");
    window_ok = window_length;
    expect_field(A_STATUS, 32'h80, 32'h80, "root valid after reconstruct");
    expect_reg(A_VAULT_STATUS, 32'h0001_0000, "VAULT_STATUS root valid");
    write_reg(A_INTR_STATE, 32'h1);

    gmd_fail_cfg = 1'b1;
    run_reconstruct(R_ERR_DECODE, "root_clear", "reconstruct ERR_DECODE");
    window_decode = window_length;
    expect_field(A_STATUS, 32'h80, 32'h0, "no root after ERR_DECODE");
    write_reg(A_INTR_STATE, 32'h1);

    gmd_fail_cfg = 1'b0;
    tag_code_cfg = CODE_BAD;
    run_reconstruct(R_ERR_TAG, "root_clear", "reconstruct ERR_TAG");
    window_tag = window_length;
    write_reg(A_INTR_STATE, 32'h1);
    $display("  window lengths: OK %0d, ERR_DECODE %0d, ERR_TAG %0d", window_ok, window_decode,
             window_tag);
    // The helper reports the fetch three cycles after the record's last beat, where the
    // specification's window opens
    check(window_ok == WINDOW_CYCLES - 3, $sformatf("window of %0d cycles from the fetch done",
                                                    window_ok));
    check(window_ok == window_decode, "ERR_DECODE window equals OK window");
    check(window_ok == window_tag, "ERR_TAG window equals OK window");

    // Level-1 GMD step dones in other orders, two of them in one cycle
    default_delays();
    kc_digest_delay = level_delay;
    level_delay = level_delay - 20;
    run_reconstruct(R_OK, "root_promote", "reconstruct, digest Keccak last in the level-1 GMD step");
    write_reg(A_INTR_STATE, 32'h1);
    default_delays();
    digest_delay = level_delay;
    run_reconstruct(R_OK, "root_promote", "reconstruct, helper and level-1 done last together");
    write_reg(A_INTR_STATE, 32'h1);
    default_delays();
    rebuild_delay = kdf_delay;
    run_reconstruct(R_OK, "root_promote", "reconstruct, encoder and Keccak end stage 2 together");
    write_reg(A_INTR_STATE, 32'h1);
    write_reg(A_INTR_ENABLE, 32'h0);

    $display("phase: unit errors");
    default_delays();
    events.delete();
    puf_fail_at   = puf_starts + 6;
    puf_fail_code = UNIT_POWER;
    push(cmd_word(C_ENROLL, 3'd0, 4'd0, 4'd0));
    pop_result(C_ENROLL, R_ERR_POWER, "enroll, power failure in readout 6");
    wait_quiet();
    expected = {"enc ENC_DRAW", "seed", "kseed", "puf stream + enroll first"};
    for (int readout = 1; readout < 6; readout++) begin
      expected.push_back("puf stream + enroll acc");
    end
    expected.push_back("clear + wipe");
    expect_events(expected, "enroll stops at the failing readout");

    events.delete();
    puf_fail_at   = puf_starts + 1;
    puf_fail_code = UNIT_HEALTH;
    push(cmd_word(C_RECONSTRUCT, 3'd0, 4'd0, 4'd0));
    pop_result(C_RECONSTRUCT, R_ERR_HEALTH, "reconstruct, health failure");
    wait_quiet();
    expected = {
      "root_clear + enc ENC_DRAW", "seed", "kseed", "puf store", "root_clear", "clear + wipe"
    };
    expect_events(expected, "reconstruct stops after the readout");

    default_delays();
    hlp_fail_op   = HLP_FETCH;
    hlp_fail_code = UNIT_BUS;
    events.delete();
    push(cmd_word(C_RECONSTRUCT, 3'd0, 4'd0, 4'd0));
    pop_result(C_RECONSTRUCT, R_ERR_BUS, "reconstruct, bus error on fetch");
    wait_quiet();
    expected = {
      "root_clear + enc ENC_DRAW",
      "seed",
      "kseed",
      "puf store",
      "hlp HLP_FETCH",
      "root_clear",
      "clear + wipe"
    };
    expect_events(expected, "reconstruct stops after the fetch");

    hlp_fail_code = UNIT_HEADER;
    push(cmd_word(C_RECONSTRUCT, 3'd0, 4'd0, 4'd0));
    pop_result(C_RECONSTRUCT, R_ERR_HEADER, "reconstruct, header error");
    wait_quiet();

    hlp_fail_op   = HLP_STORE;
    hlp_fail_code = UNIT_BUS;
    events.delete();
    push(cmd_word(C_ENROLL, 3'd0, 4'd0, 4'd0));
    pop_result(C_ENROLL, R_ERR_BUS, "enroll, bus error on store");
    wait_quiet();
    enroll_sequence(expected);
    expect_events(expected, "enroll with a failing store");
    default_delays();

    $display("phase: unit status outside the unit's set");
    // The dispatcher's own checks on unit status would stop the run here
    $assertoff(0, tb_igp_regs.u_regs.u_dispatch.a_puf_status_known);
    $assertoff(0, tb_igp_regs.u_regs.u_dispatch.a_hlp_status_known);
    write_reg(A_INTR_STATE, 32'h7);
    write_reg(A_INTR_ENABLE, 32'h1);
    default_delays();
    run_reconstruct(R_OK, "root_promote", "reconstruct ahead of the faults");
    window_ok = window_length;
    write_reg(A_INTR_STATE, 32'h1);
    foreach (FAULT_CODES[index]) begin
      unit_status_e code;
      code = FAULT_CODES[index];

      // PUF sequencer in an enroll readout, with commands queued behind it
      default_delays();
      puf_fail_at   = puf_starts + 3;
      puf_fail_code = code;
      expected = {
        "enc ENC_DRAW",
        "seed",
        "kseed",
        "puf stream + enroll first",
        "puf stream + enroll acc",
        "puf stream + enroll acc"
      };
      run_fault(cmd_word(C_ENROLL, 3'd0, 4'd0, 4'd0), index, expected, $sformatf(
                "enroll, PUF status %0d in readout 3, %0d queued", code, index));

      // PUF sequencer in the reconstruct readout
      puf_fail_at = puf_starts + 1;
      expected = {"root_clear + enc ENC_DRAW", "seed", "kseed", "puf store", "root_clear"};
      run_fault(cmd_word(C_RECONSTRUCT, 3'd0, 4'd0, 4'd0), 0, expected, $sformatf(
                "reconstruct, PUF status %0d", code));

      // Helper manager on the fetch, the header and the store
      default_delays();
      hlp_fail_op   = HLP_FETCH;
      hlp_fail_code = code;
      expected = {
        "root_clear + enc ENC_DRAW", "seed", "kseed", "puf store", "hlp HLP_FETCH", "root_clear"
      };
      run_fault(cmd_word(C_RECONSTRUCT, 3'd0, 4'd0, 4'd0), 0, expected, $sformatf(
                "reconstruct, fetch status %0d", code));

      hlp_fail_op = HLP_HEADER;
      enroll_sequence(expected);
      expected = expected[0:READOUTS+4];
      run_fault(cmd_word(C_ENROLL, 3'd0, 4'd0, 4'd0), 0, expected, $sformatf(
                "enroll, header status %0d", code));

      hlp_fail_op = HLP_STORE;
      enroll_sequence(expected);
      void'(expected.pop_back());
      run_fault(cmd_word(C_ENROLL, 3'd0, 4'd0, 4'd0), 0, expected, $sformatf(
                "enroll, store status %0d", code));

      // Helper manager inside the timed window: the window keeps its length
      hlp_fail_op = HLP_DIGEST;
      window_length = 0;
      reconstruct_sequence(expected, "root_clear");
      void'(expected.pop_back());
      run_fault(cmd_word(C_RECONSTRUCT, 3'd0, 4'd0, 4'd0), 0, expected, $sformatf(
                "reconstruct, digest status %0d", code));
      check(window_length == window_ok, $sformatf("window with digest status %0d", code));
      hlp_fail_op = HLP_TAG_CHECK;
      window_length = 0;
      run_fault(cmd_word(C_RECONSTRUCT, 3'd0, 4'd0, 4'd0), 1, expected, $sformatf(
                "reconstruct, tag check status %0d", code));
      check(window_length == window_ok, $sformatf("window with tag check status %0d", code));
    end

    // Codes of another unit's set are faults as well
    default_delays();
    foreach (FOREIGN_PUF_CODES[index]) begin
      puf_fail_at   = puf_starts + 1;
      puf_fail_code = FOREIGN_PUF_CODES[index];
      expected = {"root_clear + enc ENC_DRAW", "seed", "kseed", "puf store", "root_clear"};
      run_fault(cmd_word(C_RECONSTRUCT, 3'd0, 4'd0, 4'd0), 0, expected, $sformatf(
                "reconstruct, PUF status %0d", FOREIGN_PUF_CODES[index]));
    end
    default_delays();
    foreach (FOREIGN_HELPER_CODES[index]) begin
      hlp_fail_op   = HLP_FETCH;
      hlp_fail_code = FOREIGN_HELPER_CODES[index];
      expected = {
        "root_clear + enc ENC_DRAW", "seed", "kseed", "puf store", "hlp HLP_FETCH", "root_clear"
      };
      run_fault(cmd_word(C_RECONSTRUCT, 3'd0, 4'd0, 4'd0), 0, expected, $sformatf(
                "reconstruct, fetch status %0d", FOREIGN_HELPER_CODES[index]));
    end
    hlp_fail_op   = HLP_TAG_CHECK;
    hlp_fail_code = UNIT_BUS;
    window_length = 0;
    reconstruct_sequence(expected, "root_clear");
    void'(expected.pop_back());
    run_fault(cmd_word(C_RECONSTRUCT, 3'd0, 4'd0, 4'd0), 0, expected,
              "reconstruct, bus status on the tag check");
    check(window_length == window_ok, "window with a bus status on the tag check");
    default_delays();

    // Vault check outside the vault's set: no derive starts, and a derive queued behind it
    // must not start in the cycle after the post
    foreach (FOREIGN_DERIVE_CODES[index]) begin
      derive_check_force  = FOREIGN_DERIVE_CODES[index];
      derive_check_forced = 1'b1;
      expected.delete();
      run_fault(cmd_word(C_DERIVE, 3'd1, 4'd8, 4'b0000), 1, expected, $sformatf(
                "derive, vault check %02h", FOREIGN_DERIVE_CODES[index]));
      derive_check_forced = 1'b0;
    end
    $asserton(0, tb_igp_regs.u_regs.u_dispatch.a_puf_status_known);
    $asserton(0, tb_igp_regs.u_regs.u_dispatch.a_hlp_status_known);
    default_delays();

    $display("phase: window stages off their counts");
    pass_delay = pass_delay + 1;
    window_fault(8, "reconstruct, level-1 pass one cycle late");
    pass_delay = pass_delay - 1;
    window_fault(8, "reconstruct, level-1 pass one cycle early");
    level_delay = level_delay - 1;
    window_fault(8, "reconstruct, level-1 GMD one cycle early");
    digest_delay = level_delay + 1;
    window_fault(8, "reconstruct, digest one cycle after the level-1 done");
    feed_delay = feed_delay + 1;
    window_fault(8, "reconstruct, level-2 pass one cycle late");
    gmd_delay = gmd_delay + 1;
    window_fault(8, "reconstruct, level-2 GMD one cycle late");
    gmd_delay = gmd_delay - 1;
    window_fault(8, "reconstruct, level-2 GMD one cycle early");
    hmac_delay = hmac_delay + 1;
    window_fault(8, "reconstruct, HMAC one cycle late");
    kdf_delay = kdf_delay - 1;
    window_fault(8, "reconstruct, KDF one cycle early");
    tag_check_delay = tag_check_delay - 5;
    window_fault(8, "reconstruct, tag check five cycles early");
    pass_delay = NEVER;
    window_fault(5, "reconstruct, no level-1 pass pulse");
    level_delay = NEVER;
    window_fault(5, "reconstruct, no level-1 done");
    kc_digest_delay = NEVER;
    window_fault(5, "reconstruct, no digest Keccak done");
    feed_delay = NEVER;
    window_fault(5, "reconstruct, no feed done");
    gmd_delay = NEVER;
    window_fault(5, "reconstruct, no GMD done");
    kdf_delay = NEVER;
    window_fault(6, "reconstruct, no Keccak done in the KDF");
    hmac_delay = NEVER;
    window_fault(7, "reconstruct, no Keccak done in the HMAC");
    tag_check_delay = NEVER;
    window_fault(8, "reconstruct, no tag check done");
    gmd_fail_cfg = 1'b1;
    tag_code_cfg = CODE_BAD;
    gmd_delay = gmd_delay + 3;
    window_fault(8, "reconstruct, level-2 GMD late with a GMD failure and a bad tag");

    $display("phase: response clear at the rebuild's end count");
    write_reg(A_INTR_STATE, 32'h7);
    write_reg(A_INTR_ENABLE, 32'h1);
    default_delays();
    clear_offsets.delete();
    run_reconstruct(R_OK, "root_promote", "reconstruct, rebuild done on schedule");
    check(clear_offsets.size() == 1, $sformatf(
          "one response clear in a working window, %0d seen", clear_offsets.size()));
    clear_ok = (clear_offsets.size() > 0) ? clear_offsets[0] : 0;
    write_reg(A_INTR_STATE, 32'h1);

    // An early done clears at once, and the end count adds no second clear
    rebuild_delay = rebuild_delay - 100;
    clear_offsets.delete();
    run_reconstruct(R_OK, "root_promote", "reconstruct, rebuild done 100 cycles early");
    check((clear_offsets.size() == 1) && (clear_offsets[0] + 100 == clear_ok), $sformatf(
          "early rebuild done: %0d response clears, the first at %0d, on schedule at %0d",
          clear_offsets.size(), (clear_offsets.size() > 0) ? clear_offsets[0] : 0, clear_ok));
    write_reg(A_INTR_STATE, 32'h1);
    default_delays();

    // Without the done the clear comes at the end count, where a working rebuild ends
    rebuild_delay = NEVER;
    clear_offsets.delete();
    window_fault(6, "reconstruct, no rebuild done");
    check((clear_offsets.size() == 1) && (clear_offsets[0] == clear_ok), $sformatf(
          "stopped rebuild done: %0d response clears, the first at %0d, on schedule at %0d",
          clear_offsets.size(), (clear_offsets.size() > 0) ? clear_offsets[0] : 0, clear_ok));

    // A done after the KDF's Keccak done adds no second clear, which would restart the
    // ranged wipe, and ends the KDF stage off its count
    rebuild_delay = rebuild_delay + stage_end[STAGE_KDF] - rebuild_end + 7;
    clear_offsets.delete();
    window_fault(8, "reconstruct, rebuild done after the KDF");
    check((clear_offsets.size() == 1) && (clear_offsets[0] == clear_ok), $sformatf(
          "late rebuild done: %0d response clears, the first at %0d, on schedule at %0d",
          clear_offsets.size(), (clear_offsets.size() > 0) ? clear_offsets[0] : 0, clear_ok));

    $display("phase: window count upsets");
    // The dispatcher's own check of the window length would stop the run here
    $assertoff(0, tb_igp_regs.u_regs.u_dispatch.u_seq.a_window_left_at_end);
    for (int unsigned bit_index = 0; bit_index < COUNT_W; bit_index++) begin
      count_upset(bit_index, 100);
      count_upset(bit_index, (stage_end[STAGE_KDF] + stage_end[STAGE_HMAC]) / 2);
      count_upset(bit_index, stage_end[STAGE_CHECK]);
    end
    $asserton(0, tb_igp_regs.u_regs.u_dispatch.u_seq.a_window_left_at_end);
    default_delays();

    $display("phase: window decision codes");
    write_reg(A_INTR_STATE, 32'h7);
    write_reg(A_INTR_ENABLE, 32'h1);
    default_delays();
    tag_code_cfg = code_e'(2'b00);
    window_fault(9, "reconstruct, tag code 2'b00");
    tag_code_cfg = code_e'(2'b11);
    window_fault(9, "reconstruct, tag code 2'b11");
    gmd_fail_cfg = 1'b1;
    tag_code_cfg = code_e'(2'b11);
    window_fault(9, "reconstruct, tag code 2'b11 with a GMD failure");
    upset = UPSET_SCHEDULE_00;
    window_fault(9, "reconstruct, schedule code 2'b00");
    upset = UPSET_SCHEDULE_11;
    window_fault(9, "reconstruct, schedule code 2'b11");
    upset = UPSET_FAULT_00;
    window_fault(9, "reconstruct, window fault code 2'b00");
    upset = UPSET_FAULT_11;
    window_fault(9, "reconstruct, window fault code 2'b11");
    upset = UPSET_SCHEDULE_11;
    gmd_fail_cfg = 1'b1;
    window_fault(9, "reconstruct, schedule code 2'b11 with a GMD failure");

    $display("phase: lockstep error");
    default_delays();
    upset = UPSET_LOCKSTEP;
    window_fault(9, "reconstruct, lockstep error in stage 1", 32'h000C_0000);
    upset = UPSET_LOCKSTEP;
    gmd_fail_cfg = 1'b1;
    tag_code_cfg = CODE_BAD;
    window_fault(9, "reconstruct, lockstep error with a GMD failure and a bad tag", 32'h000C_0000);

    // Outside a window the flag raises the fatal alert at once. The flag stands for the
    // pair's, which rises in the cycle after the first difference.
    wait_quiet();
    count_before = zeroize_starts;
    @(posedge clk);
    lockstep_err <= 1'b1;
    lockstep_cycle = cycle + 1;
    wait_cycles(4);
    check(alert_fatal && (fatal_rise_cycle <= lockstep_cycle + 2), $sformatf(
          "idle: fatal alert in cycle %0d, flag raised in cycle %0d", fatal_rise_cycle,
          lockstep_cycle));
    check(zeroize_starts == count_before + 1, "idle: lockstep error starts a zeroize");
    wait_quiet();
    expect_reg(A_ALERT_CAUSE, 32'h0008_0000, "idle: ALERT_CAUSE.lockstep alone");
    expect_reg(A_RESULT, 32'h0, "idle: no result");
    reset_block();

    // A reconstruct before its window ends without a result
    write_reg(A_INTR_STATE, 32'h7);
    events.delete();
    puf_delay = 200;
    push(cmd_word(C_RECONSTRUCT, 3'd0, 4'd0, 4'd0));
    while (events.size() < 4) wait_cycles(1);
    wait_cycles(50);
    @(posedge clk);
    lockstep_err <= 1'b1;
    lockstep_cycle = cycle + 1;
    wait_cycles(4);
    check(alert_fatal && (fatal_rise_cycle <= lockstep_cycle + 2), $sformatf(
          "readout: fatal alert in cycle %0d, flag raised in cycle %0d", fatal_rise_cycle,
          lockstep_cycle));
    wait_quiet();
    expect_reg(A_ALERT_CAUSE, 32'h0008_0000, "readout: ALERT_CAUSE.lockstep alone");
    expect_reg(A_DISCARDED, 32'd1, "readout: DISCARDED counts the reconstruct");
    expect_reg(A_RESULT, 32'h0, "readout: no result");
    expect_field(A_STATUS, 32'h80, 32'h0, "readout: no root");
    reset_block();
    default_delays();

    // The keystream check's flag is deferred by the window and raised at once outside it,
    // like the lockstep flag, with its own cause. The flag stands for the generator's,
    // which rises at most two cycles after the faulty cycle.
    $display("phase: keystream check");
    upset = UPSET_KEYSTREAM;
    window_fault(9, "reconstruct, keystream fault in stage 1", 32'h0014_0000);
    upset = UPSET_KEYSTREAM;
    gmd_fail_cfg = 1'b1;
    tag_code_cfg = CODE_BAD;
    window_fault(9, "reconstruct, keystream fault with a GMD failure and a bad tag",
                 32'h0014_0000);

    wait_quiet();
    count_before = zeroize_starts;
    @(posedge clk);
    keystream_err <= 1'b1;
    keystream_cycle = cycle + 1;
    wait_cycles(4);
    check(alert_fatal && (fatal_rise_cycle <= keystream_cycle + 2), $sformatf(
          "keystream idle: fatal alert in cycle %0d, flag raised in cycle %0d", fatal_rise_cycle,
          keystream_cycle));
    check(zeroize_starts == count_before + 1, "keystream idle: the fault starts a zeroize");
    wait_quiet();
    expect_reg(A_ALERT_CAUSE, 32'h0010_0000, "keystream idle: ALERT_CAUSE.keystream alone");
    expect_reg(A_RESULT, 32'h0, "keystream idle: no result");
    reset_block();

    // An enroll in its KDF ends without a result
    write_reg(A_INTR_STATE, 32'h7);
    events.delete();
    kc_delay = 200;
    push(cmd_word(C_ENROLL, 3'd0, 4'd0, 4'd0));
    polls = 0;
    while ((events.size() == 0) ||
           (events[events.size()-1] != "enroll majority + kc KM_KDF KC_ENROLL KD_NONE")) begin
      wait_cycles(1);
      polls++;
      if (polls > POLL_LIMIT) $fatal(1, "keystream enroll: KDF never started");
    end
    wait_cycles(50);
    @(posedge clk);
    keystream_err <= 1'b1;
    keystream_cycle = cycle + 1;
    wait_cycles(4);
    check(alert_fatal && (fatal_rise_cycle <= keystream_cycle + 2), $sformatf(
          "keystream enroll: fatal alert in cycle %0d, flag raised in cycle %0d",
          fatal_rise_cycle, keystream_cycle));
    wait_quiet();
    expect_reg(A_ALERT_CAUSE, 32'h0010_0000, "keystream enroll: ALERT_CAUSE.keystream alone");
    expect_reg(A_DISCARDED, 32'd1, "keystream enroll: DISCARDED counts the enroll");
    expect_reg(A_RESULT, 32'h0, "keystream enroll: no result");
    reset_block();
    default_delays();

    // A derive from the root ends without a result
    run_reconstruct(R_OK, "root_promote", "keystream derive: reconstruct before it");
    write_reg(A_INTR_STATE, 32'h7);
    events.delete();
    kc_delay = 200;
    derive_delay = 200;
    push(cmd_word(C_DERIVE, 3'd2, 4'd8, 4'b0000));
    polls = 0;
    while ((events.size() == 0) ||
           (events[events.size()-1] != "kc KM_DERIVE KC_VAULT KD_SLOT + derive")) begin
      wait_cycles(1);
      polls++;
      if (polls > POLL_LIMIT) $fatal(1, "keystream derive: derive never started");
    end
    wait_cycles(20);
    @(posedge clk);
    keystream_err <= 1'b1;
    keystream_cycle = cycle + 1;
    wait_cycles(4);
    check(alert_fatal && (fatal_rise_cycle <= keystream_cycle + 2), $sformatf(
          "keystream derive: fatal alert in cycle %0d, flag raised in cycle %0d",
          fatal_rise_cycle, keystream_cycle));
    wait_quiet();
    expect_reg(A_ALERT_CAUSE, 32'h0010_0000, "keystream derive: ALERT_CAUSE.keystream alone");
    expect_reg(A_DISCARDED, 32'd1, "keystream derive: DISCARDED counts the derive");
    expect_reg(A_RESULT, 32'h0, "keystream derive: no result");
    reset_block();
    default_delays();

    $display("phase: derive");
    run_reconstruct(R_OK, "root_promote", "reconstruct before derive");
    // The label is captured at the push
    for (int word = 0; word < 8; word++) begin
      write_reg(A_LABEL0 + 12'(4 * word), 32'hC0DE_0000 + 32'(word));
    end
    puf_delay = 40;
    push(cmd_word(C_ENROLL, 3'd0, 4'd0, 4'd0));
    events.delete();
    push(cmd_word(C_DERIVE, 3'd2, 4'd8, 4'b0000));
    for (int word = 0; word < 8; word++) begin
      write_reg(A_LABEL0 + 12'(4 * word), 32'hDEAD_0000 + 32'(word));
    end
    pop_result(C_ENROLL, R_OK, "enroll ahead of derive");
    pop_result(C_DERIVE, R_OK, "derive slot 2 from the root");
    wait_quiet();
    check(
        derive_label_seen == {
      32'hC0DE_0007, 32'hC0DE_0006, 32'hC0DE_0005, 32'hC0DE_0004,
      32'hC0DE_0003, 32'hC0DE_0002, 32'hC0DE_0001, 32'hC0DE_0000
    },
        "derive label is the one staged at the push");
    check(events[events.size()-1] == "kc KM_DERIVE KC_VAULT KD_SLOT + derive",
          "derive starts Keccak and the vault together");
    default_delays();

    events.delete();
    count_before = ks_seed_starts;
    push(cmd_word(C_DERIVE, 3'd3, 4'd8, 4'b1101));
    pop_result(C_DERIVE, R_OK, "derive locked exportable slot 3");
    push(cmd_word(C_DERIVE, 3'd3, 4'd2, 4'b0000));
    pop_result(C_DERIVE, R_ERR_SLOT_LOCKED, "derive into a locked slot");
    push(cmd_word(C_DERIVE, 3'd4, 4'd6, 4'b0000));
    pop_result(C_DERIVE, R_ERR_PARENT, "derive from an empty slot");
    push(cmd_word(C_DERIVE, 3'd4, 4'd3, 4'b0000));
    pop_result(C_DERIVE, R_ERR_PARENT, "derive from an exportable slot");
    push(cmd_word(C_DERIVE, 3'd2, 4'd2, 4'b0000));
    pop_result(C_DERIVE, R_ERR_PARENT, "derive with parent equal to slot");
    push(cmd_word(C_DERIVE, 3'd3, 4'd6, 4'b0000));
    pop_result(C_DERIVE, R_ERR_SLOT_LOCKED, "locked slot is checked before the parent");
    wait_quiet();
    expected = {"kseed", "kc KM_DERIVE KC_VAULT KD_SLOT + derive"};
    expect_events(expected, "failed derives start nothing");
    expect_reg(A_VAULT_STATUS, 32'h0001_080C, "VAULT_STATUS after derives");
    check(ks_seed_starts == count_before + 1, "one seed draw for one derive that passed its checks");
    expect_reg(A_SLOT_POLICY, 32'h0000_D000, "SLOT_POLICY after derives");
    gmd_fail_cfg = 1'b1;
    run_reconstruct(R_ERR_DECODE, "root_clear", "reconstruct that drops the root");
    default_delays();
    push(cmd_word(C_DERIVE, 3'd5, 4'd8, 4'b0000));
    pop_result(C_DERIVE, R_ERR_NO_ROOT, "derive from the root with no root");

    $display("phase: interrupt set and clear in one cycle");
    same_cycle_seen = 1'b0;
    for (int gap = 0; gap < 4; gap++) begin
      push(cmd_word(C_DERIVE, 3'd6, 4'd7, 4'b0000));
      push_cycle = last_ready_cycle;
      wait_cycles(gap);
      write_reg(A_INTR_STATE, 32'h1);
      clear_cycle = last_ready_cycle;
      wait_cycles(8);
      read_reg(A_INTR_STATE, data);
      check(result_push_cycle > push_cycle, "result posted after its push");
      check(data[0] == (result_push_cycle >= clear_cycle), $sformatf(
            "INTR_STATE.result with the post in cycle %0d and the clear in %0d",
            result_push_cycle,
            clear_cycle
            ));
      if (result_push_cycle == clear_cycle) begin
        same_cycle_seen = 1'b1;
      end
      pop_result(C_DERIVE, R_ERR_PARENT, "derive for the interrupt race");
      write_reg(A_INTR_STATE, 32'h7);
    end
    check(same_cycle_seen, "a result was posted in the cycle of a clear");

    $display("phase: queue full and result queue full");
    default_delays();
    puf_delay = 30;
    push(cmd_word(C_ENROLL, 3'd0, 4'd0, 4'd0));
    for (int index = 0; index < 4; index++) begin
      push(cmd_word(C_DERIVE, 3'(index) ^ 3'd4, 4'd7, 4'b0000));
    end
    expect_field(A_STATUS, 32'hF, 32'h9, "busy with four queued commands");
    push(cmd_word(C_DERIVE, 3'd0, 4'd7, 4'b0000), 1'b1);
    expect_field(A_STATUS, 32'hF, 32'h9, "fifth push refused, queue unchanged");

    // Leave every result in place: the last command waits for room
    polls = 0;
    do begin
      wait_cycles(20);
      read_reg(A_STATUS, data);
      polls++;
      if (polls > 1000) $fatal(1, "result queue never filled");
    end while (data[6:4] != 3'd4);
    wait_cycles(200);
    expect_field(A_STATUS, 32'h7F, 32'h42, "four results and one waiting command");
    pop_result(C_ENROLL, R_OK, "first result");
    wait_cycles(50);
    expect_field(A_STATUS, 32'h7F, 32'h40, "waiting command ran after one pop");
    for (int index = 0; index < 4; index++) begin
      pop_result(C_DERIVE, R_ERR_PARENT, $sformatf("derive result %0d", index));
    end
    expect_reg(A_RESULT, 32'h0, "result queue empty");
    wait_quiet();

    $display("phase: zeroize with a running command and four queued");
    default_delays();
    push(cmd_word(C_DERIVE, 3'd6, 4'd7, 4'b0000));
    wait_cycles(20);
    expect_field(A_STATUS, 32'h70, 32'h10, "one result before the zeroize");
    puf_delay = 30;
    push(cmd_word(C_ENROLL, 3'd0, 4'd0, 4'd0));
    for (int index = 0; index < 4; index++) begin
      push(cmd_word(C_DERIVE, 3'(index), 4'd8, 4'b0000));
    end
    expect_field(A_STATUS, 32'hF, 32'h9, "running command and four queued");
    count_before  = zeroize_starts;
    clears_before = clears;
    write_reg(A_INTR_ENABLE, 32'h2);
    write_reg(A_ZEROIZE, 32'h1);
    expect_field(A_STATUS, 32'h200, 32'h200, "STATUS.zeroize_busy");
    push(cmd_word(C_LOCK, 3'd0, 4'd0, 4'd0), 1'b1);
    write_reg(A_ZEROIZE, 32'h1);
    // No register access from here, so the interrupt must arrive with the clock gated
    wait_cycles(200);
    check(zeroize_starts == count_before + 1, "one zeroize for two requests");
    check(zeroize_reqs == 1, "request ignored while a zeroize runs");
    check(clears > clears_before, "units cleared by the zeroize");
    check(!zeroize_active, "zeroize over");
    check(irq, "zeroize_done interrupt raised with the register clock gated");
    expect_field(A_INTR_STATE, 32'h2, 32'h2, "INTR_STATE.zeroize_done");
    write_reg(A_INTR_ENABLE, 32'h0);
    expect_reg(A_DISCARDED, 32'd5, "DISCARDED counts the running and four queued commands");
    expect_field(A_STATUS, 32'hFFF, 32'h010, "queue empty, one result kept");
    read_reg(A_RESULT, data, 1'b1, 3'b000);
    check_eq(data, 32'h0, "unprivileged RESULT read returns zero");
    pop_result(C_DERIVE, R_ERR_PARENT, "result kept through the zeroize");
    expect_reg(A_RESULT, 32'h0, "no result from the abandoned commands");
    write_reg(A_INTR_STATE, 32'h7);

    $display("phase: zeroize inside the timed window");
    default_delays();
    stage1_started <= 1'b0;
    push(cmd_word(C_RECONSTRUCT, 3'd0, 4'd0, 4'd0));
    polls = 0;
    while (!stage1_started) begin
      wait_cycles(1);
      polls++;
      if (polls > POLL_LIMIT) $fatal(1, "window stage 1 never started");
    end
    wait_cycles(20);
    check(gmd_busy, "GMD still busy in stage 1");
    write_reg(A_ZEROIZE, 32'h1);
    wait_cycles(100);
    check(!gmd_busy, "GMD cleared by the zeroize");
    wait_quiet();
    expect_reg(A_DISCARDED, 32'd1, "DISCARDED counts the reconstruct");
    expect_reg(A_RESULT, 32'h0, "no result from the abandoned reconstruct");
    expect_field(A_STATUS, 32'h80, 32'h0, "no root after the zeroize");
    write_reg(A_INTR_STATE, 32'h7);
    default_delays();
    run_reconstruct(R_OK, "root_promote", "reconstruct after a zeroize");

    $display("phase: keystream seed withheld");
    default_delays();
    run_reconstruct(R_OK, "root_promote", "reconstruct before a withheld derive seed");
    seed_withheld(cmd_word(C_DERIVE, 3'd5, 4'd8, 4'b0000), 0, "derive, seed withheld");
    seed_withheld(cmd_word(C_RECONSTRUCT, 3'd0, 4'd0, 4'd0), 2, "reconstruct, seed withheld");
    seed_withheld(cmd_word(C_ENROLL, 3'd0, 4'd0, 4'd0), 2, "enroll, seed withheld");
    run_reconstruct(R_OK, "root_promote", "reconstruct after the withheld seeds");

    $display("phase: zeroize in every step");
    // Slow units keep the dispatcher in each step while the zeroize write completes
    puf_delay = 40;
    enroll_delay = 40;
    enc_delay = 40;
    hlp_delay = 40;
    kc_delay = 40;
    seed_delay = 40;
    ks_seed_delay = 40;
    derive_delay = 40;
    begin
      // Start lines of the enroll steps in the design guide's sequence
      int unsigned enroll_lines[10] = '{0, 1, 2, 3, 3 + READOUTS, 4 + READOUTS, 5 + READOUTS,
                                        6 + READOUTS, 7 + READOUTS, 8 + READOUTS};
      foreach (enroll_lines[i]) begin
        zeroize_in_step(cmd_word(C_ENROLL, 3'd0, 4'd0, 4'd0), enroll_lines[i],
                        $sformatf("zeroize in enroll line %0d", enroll_lines[i]));
      end
    end
    for (int unsigned line = 0; line < 9; line++) begin
      zeroize_in_step(cmd_word(C_RECONSTRUCT, 3'd0, 4'd0, 4'd0), line,
                      $sformatf("zeroize in reconstruct line %0d", line));
    end
    default_delays();
    run_reconstruct(R_OK, "root_promote", "reconstruct before a zeroized derive");
    kc_delay = 40;
    derive_delay = 40;
    zeroize_in_step(cmd_word(C_DERIVE, 3'd2, 4'd8, 4'b0000), 0, "zeroize in a derive seed draw");
    default_delays();
    run_reconstruct(R_OK, "root_promote", "reconstruct before a second zeroized derive");
    kc_delay = 40;
    derive_delay = 40;
    zeroize_in_step(cmd_word(C_DERIVE, 3'd2, 4'd8, 4'b0000), 1, "zeroize in a derive");
    default_delays();

    // The derive check lasts one cycle, so sweep the zeroize across the derive's start
    kc_delay = 40;
    derive_delay = 40;
    for (int unsigned left = 1; left <= 8; left++) begin
      zeroize_at_derive_start(left);
    end
    default_delays();

    $display("phase: zeroize with a late and long wipe");
    wait_quiet();
    write_reg(A_INTR_STATE, 32'h7);
    write_reg(A_INTR_ENABLE, 32'h2);
    watch_zeroize_irq <= 1'b1;
    // Raise the wipe busy flag one and two cycles late. The alert controller gives the flag
    // three cycles to rise, so a later flag is outside the design.
    for (int lag = 1; lag <= 2; lag++) begin
      wipe_lag = lag;
      wipe_length = FULL_WIPE_CYCLES;
      zeroize_cycle = cycle;
      write_reg(A_ZEROIZE, 32'h1);
      polls = 0;
      do begin
        read_reg(A_STATUS, data);
        if (zeroize_wiping) begin
          check_eq(data & 32'h200, 32'h200, $sformatf(
                   "STATUS.zeroize_busy during the wipe, lag %0d", lag));
        end
        read_reg(A_INTR_STATE, data);
        if (zeroize_wiping) begin
          check_eq(data & 32'h2, 32'h0, $sformatf("no zeroize_done during the wipe, lag %0d", lag));
        end
        polls++;
        if (polls > POLL_LIMIT) $fatal(1, "late wipe never ended");
      end while (zeroize_wiping);
      wait_cycles(10);
      check(!zeroize_active, $sformatf("zeroize over after the late wipe, lag %0d", lag));
      check(cycle - zeroize_cycle > FULL_WIPE_CYCLES + lag, $sformatf(
            "zeroize lasted through the late wipe, lag %0d", lag));
      check(irq, $sformatf("zeroize_done interrupt after the late wipe, lag %0d", lag));
      expect_field(A_STATUS, 32'h600, 32'h0, "zeroize and wipe busy clear after the late wipe");
      write_reg(A_INTR_STATE, 32'h7);
    end
    watch_zeroize_irq <= 1'b0;
    wipe_lag = 0;
    wipe_length = WIPE_CYCLES;
    write_reg(A_INTR_ENABLE, 32'h0);
    wait_quiet();

    $display("phase: measure");
    default_delays();
    measure_lanes = '{64'h0706_0504_0302_0100, 64'h0F0E_0D0C_0B0A_0908, 64'h1716_1514_1312_1110,
                      64'h1F1E_1D1C_1B1A_1918};
    for (int word = 0; word < 8; word++) begin
      write_reg(A_LABEL0 + 12'(4 * word), 32'h5EA5_0000 + 32'(word));
    end
    events.delete();
    range_wipes.delete();
    push(cmd_word(C_MEASURE, 3'd0, 4'd0, 4'd0));
    pop_result(C_MEASURE, R_OK, "MEASURE");
    wait_quiet();
    expected = {"kseed", "kc KM_HASH KC_PKA KD_NONE + pka PH_MEASURE", "kclear", "clear"};
    expect_events(expected, "MEASURE");
    check(range_wipes.size() == 0, "MEASURE wipes no row");
    check(derive_label == {
      32'h5EA5_0007, 32'h5EA5_0006, 32'h5EA5_0005, 32'h5EA5_0004,
      32'h5EA5_0003, 32'h5EA5_0002, 32'h5EA5_0001, 32'h5EA5_0000
    }, "MEASURE label is the one staged at the push");
    expect_measure({measure_lanes[3], measure_lanes[2], measure_lanes[1], measure_lanes[0]},
                   "MEASURE result, lane 0 in words 0 and 1");
    check(measure == {measure_lanes[3], measure_lanes[2], measure_lanes[1], measure_lanes[0]},
          "the engine sees the new M");
    measure_lanes = '{64'hA0, 64'hA1, 64'hA2, 64'hA3};
    push(cmd_word(C_MEASURE, 3'd0, 4'd0, 4'd0));
    pop_result(C_MEASURE, R_OK, "second MEASURE");
    expect_measure({64'hA3, 64'hA2, 64'hA1, 64'hA0}, "second MEASURE result");

    // M changes only in the post, and a zeroize during a MEASURE keeps it
    pka_hash_delay = 40;
    hash_delay = 40;
    zeroize_in_step(cmd_word(C_MEASURE, 3'd0, 4'd0, 4'd0), 1, "zeroize in a MEASURE hash");
    expect_measure({64'hA3, 64'hA2, 64'hA1, 64'hA0}, "M kept over a zeroize in a MEASURE");
    zeroize_in_step(cmd_word(C_MEASURE, 3'd0, 4'd0, 4'd0), 0, "zeroize in a MEASURE seed draw");
    default_delays();
    seed_withheld(cmd_word(C_MEASURE, 3'd0, 4'd0, 4'd0), 0, "MEASURE, seed withheld");
    expect_measure({64'hA3, 64'hA2, 64'hA1, 64'hA0}, "M kept over the zeroize of a waiting MEASURE");

    $display("phase: attest");
    default_delays();
    begin
      int unsigned latency_key;
      int unsigned latency_sign;
      int unsigned latency_other;

      // Without a root both commands end at once, draw nothing and start nothing
      events.delete();
      push(cmd_word(C_ATTEST_KEY, 3'd0, 4'd0, 4'd0));
      pop_result(C_ATTEST_KEY, R_ERR_NO_ROOT, "ATTEST_KEY without a root");
      push(cmd_word(C_ATTEST_SIGN, 3'd0, 4'd0, 4'd0));
      pop_result(C_ATTEST_SIGN, R_ERR_NO_ROOT, "ATTEST_SIGN without a root");
      wait_quiet();
      expected.delete();
      expect_events(expected, "attest without a root starts nothing");

      run_reconstruct(R_OK, "root_promote", "reconstruct before attest");
      run_attest(1'b0, R_OK, 32'h1000_0000, "ATTEST_KEY", latency_key);
      check(attest_out_busy_cycles == 0, "ATTEST_OUT zero while an attest command runs");
      run_attest(1'b1, R_OK, 32'h2000_0000, "ATTEST_SIGN", latency_sign);
      $display("  latency from the last draw to the post: ATTEST_KEY %0d, ATTEST_SIGN %0d",
               latency_key, latency_sign);

      // r or s zero: no output, no alert, the same latency
      pka_status = UNIT_RETRY;
      run_attest(1'b1, R_ERR_RETRY, 32'h3000_0000, "ATTEST_SIGN with r or s zero",
                 latency_other);
      check(latency_other == latency_sign, $sformatf(
            "ERR_RETRY after %0d cycles, OK after %0d", latency_other, latency_sign));
      check(!alert_fatal && !fatal, "ERR_RETRY is not a fault");
      pka_status = UNIT_OK;

      // A MEASURE and a failed push leave ATTEST_OUT alone, the start of an attest command
      // clears it, and so does a zeroize
      run_attest(1'b0, R_OK, 32'h4000_0000, "ATTEST_KEY before a MEASURE", latency_other);
      push(cmd_word(C_MEASURE, 3'd0, 4'd0, 4'd0));
      pop_result(C_MEASURE, R_OK, "MEASURE between attest commands");
      expect_attest_out(32'h4000_0000, 1'b0, "ATTEST_OUT kept over a MEASURE");
      pka_run_delay = 2000;
      push(cmd_word(C_ATTEST_SIGN, 3'd0, 4'd0, 4'd0));
      wait_cycles(4);
      expect_attest_out(32'h0, 1'b1, "ATTEST_OUT cleared when an attest command starts");
      write_reg(A_ZEROIZE, 32'h1);
      wait_quiet();
      expect_reg(A_RESULT, 32'h0, "no result from a zeroized ATTEST_SIGN");
      write_reg(A_INTR_STATE, 32'h7);
      default_delays();
      run_reconstruct(R_OK, "root_promote", "reconstruct before a zeroize of ATTEST_OUT");
      run_attest(1'b1, R_OK, 32'h5000_0000, "ATTEST_SIGN before a zeroize", latency_other);
      write_reg(A_ZEROIZE, 32'h1);
      wait_quiet();
      expect_attest_out(32'h0, 1'b1, "ATTEST_OUT cleared by a zeroize");
      write_reg(A_INTR_STATE, 32'h7);
      run_reconstruct(R_OK, "root_promote", "reconstruct before a failed reconstruct");
      run_attest(1'b0, R_OK, 32'h6000_0000, "ATTEST_KEY before losing the root", latency_other);
      tag_code_cfg = CODE_BAD;
      run_reconstruct(R_ERR_TAG, "root_clear", "reconstruct that loses the root");
      tag_code_cfg = CODE_GOOD;
      push(cmd_word(C_ATTEST_KEY, 3'd0, 4'd0, 4'd0));
      pop_result(C_ATTEST_KEY, R_ERR_NO_ROOT, "ATTEST_KEY after the root is lost");
      expect_attest_out(32'h0, 1'b1, "ATTEST_OUT cleared by an attest command without a root");

      // Faults: a bad code, a status outside the command's set, a code that turns bad
      // during the wipe. Each ends after the same number of cycles as an OK.
      for (int check_index = 0; check_index < NUM_PKA_CHECKS; check_index++) begin
        run_reconstruct(R_OK, "root_promote", "reconstruct before a failed check");
        pka_codes[check_index] = (check_index % 2 == 0) ? CODE_BAD : code_e'(2'b11);
        attest_fault(check_index % 2 == 1, $sformatf("check %0d failed", check_index));
        check(result_push_cycle - draw_done_cycle ==
              ((check_index % 2 == 1) ? latency_sign : latency_key), $sformatf(
              "check %0d failed: posted after the latency of an OK", check_index));
      end
      $assertoff(0, tb_igp_regs.u_regs.u_dispatch.a_pka_status_known);
      foreach (FAULT_CODES[index]) begin
        run_reconstruct(R_OK, "root_promote", "reconstruct before an engine status fault");
        pka_status = FAULT_CODES[index];
        attest_fault(1'b1, $sformatf("engine status %04b", FAULT_CODES[index]));
        check(result_push_cycle - draw_done_cycle == latency_sign, "status fault latency");
      end
      $asserton(0, tb_igp_regs.u_regs.u_dispatch.a_pka_status_known);
      run_reconstruct(R_OK, "root_promote", "reconstruct before a retry of ATTEST_KEY");
      pka_status = UNIT_RETRY;
      attest_fault(1'b0, "ATTEST_KEY with the engine's retry status");
      run_reconstruct(R_OK, "root_promote", "reconstruct before a late code fault");
      fork
        begin
          while (!(pka_done && (pka_step == PKA_RUN))) @(posedge clk);
          #1 pka_codes[CK_OUT] = CODE_BAD;
        end
        attest_fault(1'b1, "code bad after the program's end");
      join
      check(result_push_cycle - draw_done_cycle == latency_sign, $sformatf(
            "late code fault after %0d cycles, OK after %0d", result_push_cycle - draw_done_cycle,
            latency_sign));
    end

    // Zeroize in each step of an attest command
    default_delays();
    pka_draw_delay = 60;
    pka_hash_delay = 60;
    pka_run_delay = 60;
    xof_delay = 60;
    hash_delay = 60;
    for (int unsigned line = 0; line < 8; line++) begin
      run_reconstruct(R_OK, "root_promote", "reconstruct before a zeroized ATTEST_SIGN");
      zeroize_in_step(cmd_word(C_ATTEST_SIGN, 3'd0, 4'd0, 4'd0), line,
                      $sformatf("zeroize in ATTEST_SIGN line %0d", line));
      check(!pka_busy && !root_busy, "engine and root stream idle after the zeroize");
    end
    run_reconstruct(R_OK, "root_promote", "reconstruct before a withheld attest seed");
    seed_withheld(cmd_word(C_ATTEST_KEY, 3'd0, 4'd0, 4'd0), 0, "ATTEST_KEY, seed withheld");
    default_delays();

    $display("phase: attest after LOCK");
    measure_lanes = '{64'hB0, 64'hB1, 64'hB2, 64'hB3};
    push(cmd_word(C_MEASURE, 3'd0, 4'd0, 4'd0));
    pop_result(C_MEASURE, R_OK, "MEASURE before LOCK");
    run_reconstruct(R_OK, "root_promote", "reconstruct before LOCK");
    push(cmd_word(C_LOCK, 3'd0, 4'd0, 4'd0));
    pop_result(C_LOCK, R_OK, "LOCK before attest");
    events.delete();
    push(cmd_word(C_MEASURE, 3'd0, 4'd0, 4'd0));
    pop_result(C_MEASURE, R_ERR_LOCKED, "MEASURE after LOCK");
    wait_quiet();
    expected.delete();
    expect_events(expected, "MEASURE after LOCK starts nothing");
    expect_measure({64'hB3, 64'hB2, 64'hB1, 64'hB0}, "M frozen by LOCK");
    begin
      int unsigned latency;
      run_attest(1'b0, R_OK, 32'h7000_0000, "ATTEST_KEY after LOCK", latency);
      run_attest(1'b1, R_OK, 32'h8000_0000, "ATTEST_SIGN after LOCK", latency);
    end

    $display("phase: lock");
    events.delete();
    push(cmd_word(C_LOCK, 3'd0, 4'd0, 4'd0));
    pop_result(C_LOCK, R_OK, "LOCK");
    expect_field(A_STATUS, 32'h100, 32'h100, "STATUS.locked");
    push(cmd_word(C_ENROLL, 3'd0, 4'd0, 4'd0));
    pop_result(C_ENROLL, R_ERR_LOCKED, "enroll after LOCK");
    push(cmd_word(C_RECONSTRUCT, 3'd0, 4'd0, 4'd0));
    pop_result(C_RECONSTRUCT, R_ERR_LOCKED, "reconstruct after LOCK");
    push(cmd_word(C_DERIVE, 3'd3, 4'd6, 4'b0000));
    pop_result(C_DERIVE, R_ERR_LOCKED, "derive after LOCK, checked before the vault");
    push(cmd_word(C_LOCK, 3'd0, 4'd0, 4'd0));
    pop_result(C_LOCK, R_OK, "second LOCK");
    wait_quiet();
    expected.delete();
    expect_events(expected, "nothing starts after LOCK");
    write_reg(A_ZEROIZE, 32'h1);
    wait_cycles(5);
    wait_quiet();
    expect_field(A_STATUS, 32'h100, 32'h100, "lock kept through a zeroize");
    write_reg(A_INTR_STATE, 32'h7);

    $display("phase: reset in the middle of a command");
    default_delays();
    puf_delay = 20;
    count_before = 0;
    rst_n <= 1'b0;
    wait_cycles(3);
    rst_n <= 1'b1;
    wait_cycles(1);
    wait_quiet();
    count_before = puf_starts;
    push(cmd_word(C_ENROLL, 3'd0, 4'd0, 4'd0));
    while (puf_starts < count_before + 3) wait_cycles(1);
    // Reset arrives in the cycle the access would have completed
    fork
      begin
        apb(1'b0, A_ID, 32'h0, 4'h0, 3'b001, data, err);
      end
      begin
        wait_cycles(2);
        rst_n <= 1'b0;
        wait_cycles(3);
        rst_n <= 1'b1;
        release_cycle = cycle + 1;
      end
    join
    check_eq(data, 32'h49475001, "access cut by reset completes after reset");
    check_eq(last_ready_cycle, release_cycle + 1,
             "cut access ready in the second cycle after reset");
    wait_cycles(5);
    rst_n <= 1'b0;
    wait_cycles(3);
    check(!irq && !alert_fatal && !alert_recov && !pready, "outputs quiet in reset");
    // The first access starts in the first cycle after reset
    rst_n <= 1'b1;
    release_cycle = cycle + 1;
    apb(1'b0, A_STATUS, 32'h0, 4'h0, 3'b001, data, err);
    check_eq(data, 32'h400, "STATUS in the first access after reset");
    check(!err && (last_wait == 2), "first access after reset has one wait state");
    check_eq(last_ready_cycle, release_cycle + 2,
             "first access after reset ends in its third cycle");
    // A command pushed during the wipe after reset waits for it
    push(cmd_word(C_DERIVE, 3'd1, 4'd7, 4'b0000));
    wait_cycles(4);
    expect_reg(A_STATUS, 32'h402, "command queued behind the wipe after reset");
    pop_result(C_DERIVE, R_ERR_PARENT, "command run after the wipe");
    check(result_push_cycle > release_cycle + WIPE_CYCLES, "command started after the wipe");
    wait_quiet();
    wait_cycles(200);
    expect_reg(A_RESULT, 32'h0, "no result from the command cut by reset");
    expect_reg(A_STATUS, 32'h0, "reset cleared lock and queues");
    expect_measure('0, "reset cleared M");

    $display("phase: fatal alert");
    default_delays();
    puf_delay = 20;
    count_before = puf_starts;
    push(cmd_word(C_ENROLL, 3'd0, 4'd0, 4'd0));
    while (puf_starts < count_before + 2) wait_cycles(1);
    count_before = zeroize_starts;
    other_fsm_err[FS_PUF] <= 1'b1;
    wait_cycles(1);
    other_fsm_err <= '0;
    wait_cycles(2);
    check(alert_fatal && fatal, "fatal alert from a one-hot error");
    check(zeroize_active && (zeroize_starts == count_before + 1), "fatal started a zeroize");
    expect_field(A_STATUS, 32'h800, 32'h800, "STATUS.fatal");
    expect_reg(A_ALERT_CAUSE, 32'h0001_0000, "ALERT_CAUSE.fatal fsm");
    push(cmd_word(C_LOCK, 3'd0, 4'd0, 4'd0), 1'b1);
    wait_cycles(200);
    check(!zeroize_active, "fatal zeroize ends");
    expect_reg(A_DISCARDED, 32'd1, "running command discarded by the fatal zeroize");
    expect_reg(A_RESULT, 32'h0, "no result after the fatal");
    push(cmd_word(C_LOCK, 3'd0, 4'd0, 4'd0), 1'b1);
    vault_mismatch <= 1'b1;
    wait_cycles(1);
    vault_mismatch <= 1'b0;
    wait_cycles(2);
    expect_reg(A_ALERT_CAUSE, 32'h0003_0000, "ALERT_CAUSE.fatal mismatch");
    wait_cycles(100);
    check(alert_fatal, "fatal alert sticky");
    expect_field(A_STATUS, 32'hA01, 32'h800, "idle and refused after the fatal");
    rst_n <= 1'b0;
    wait_cycles(2);
    rst_n <= 1'b1;
    wait_cycles(2);
    check(!alert_fatal && !fatal, "reset clears the fatal alert");

    // Monitors
    check(reset_cycles_checked > 0, "reset cycles monitored");
    check(zeroize_wipe_cycles > 2 * FULL_WIPE_CYCLES, "zeroize flag monitored through the wipes");
    check(idle_key_dest_errors == 0, "key destination none outside its steps");
    check(unseeded_kc_starts == 0, "Keccak started only with a keystream seed");
    check(seed_kept_cycles == 0, "no keystream seed kept while the dispatcher is idle");
    check(
        (puf_errors + enroll_errors + enc_errors + hlp_errors + gmd_errors + kc_errors +
           seed_errors + ks_seed_errors + derive_errors + pass_errors + level_errors + pka_errors +
           root_errors) == 0,
        "selects held until done");

    if (errors == 0) begin
      $display("TEST PASSED: %0d checks", checks);
    end else begin
      $display("TEST FAILED: %0d of %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
