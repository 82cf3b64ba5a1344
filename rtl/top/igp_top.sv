// Igil-PUF top level

module igp_top
  import igp_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_cg_test_en,

    // APB4 register port
    input  logic                               i_psel,
    input  logic                               i_penable,
    input  logic                               i_pwrite,
    input  logic [11:0]                        i_paddr,
    input  logic [31:0]                        i_pwdata,
    input  logic [3:0]                         i_pstrb,
    input  logic [2:0]                         i_pprot,
    output logic [31:0]                        o_prdata,
    output logic                               o_pready,
    output logic                               o_pslverr,

    // AHB-Lite manager to NVM
    output logic [31:0]                        o_haddr,
    output logic [1:0]                         o_htrans,
    output logic                               o_hwrite,
    output logic [2:0]                         o_hsize,
    output logic [2:0]                         o_hburst,
    output logic [3:0]                         o_hprot,
    output logic                               o_hmastlock,
    output logic [31:0]                        o_hwdata,
    input  logic [31:0]                        i_hrdata,
    input  logic                               i_hready,
    input  logic                               i_hresp,

    // PUF SRAM and power switch
    output logic                               o_puf_cs,
    output logic                               o_puf_we,
    output logic [PUF_ADDR_W-1:0]              o_puf_addr,
    output logic [PUF_WORD_W-1:0]              o_puf_wdata,
    input  logic [PUF_WORD_W-1:0]              i_puf_rdata,
    output logic                               o_puf_pwr_req,
    input  logic                               i_puf_pwr_ack,

    // Ring-oscillator array and power switch
    output logic                               o_ro_pwr_req,
    input  logic                               i_ro_pwr_ack,
    output logic [RO_GROUP_W-1:0]              o_ro_group,
    output logic                               o_ro_run,
    output logic                               o_ro_cs,
    output logic [RO_PAIR_W-1:0]               o_ro_pair,
    input  logic [RO_DATA_W-1:0]               i_ro_rdata,

    // Entropy source
    output logic                               o_ent_req,
    input  logic                               i_ent_ack,
    input  logic [31:0]                        i_ent_data,

    // Sideload ports
    input  logic [NUM_PORTS-1:0]               i_sl_req,
    input  logic [NUM_PORTS-1:0][SLOT_W-1:0]   i_sl_slot,
    output logic [NUM_PORTS-1:0]               o_sl_ack,
    output logic [NUM_PORTS-1:0]               o_sl_err,
    output logic [NUM_PORTS-1:0][KEY_W-1:0]    o_sl_key,

    // Interrupt and alerts
    output logic                               o_irq,
    output logic                               o_alert_fatal,
    output logic                               o_alert_recov
);

  // Internal reset copies, one per unit and one for the port outputs
  localparam int unsigned RST_REGS = 0;
  localparam int unsigned RST_ALERT = 1;
  localparam int unsigned RST_WRAM = 2;
  localparam int unsigned RST_ENTROPY = 3;
  localparam int unsigned RST_KEYSTREAM = 4;
  localparam int unsigned RST_PUF = 5;
  localparam int unsigned RST_ENROLL = 6;
  localparam int unsigned RST_ENCODER = 7;
  localparam int unsigned RST_HELPER = 8;
  localparam int unsigned RST_PAIR = 9;
  localparam int unsigned RST_KECCAK = 10;
  localparam int unsigned RST_VAULT = 11;
  localparam int unsigned RST_PKA = 12;
  localparam int unsigned RST_PORTS = 13;
  localparam int unsigned NUM_RST = 14;

  logic [NUM_RST-1:0] unit_rst_n;

  // Port outputs ahead of the reset gate
  logic [1:0] htrans;
  logic puf_cs;
  logic puf_we;
  logic [PUF_WORD_W-1:0] puf_wdata;
  logic puf_pwr_req;
  logic ro_pwr_req;
  logic [RO_GROUP_W-1:0] ro_group;
  logic ro_run;
  logic ro_cs;
  logic [RO_PAIR_W-1:0] ro_pair;
  logic ent_port_req;
  logic [NUM_PORTS-1:0] sl_ack;
  logic [NUM_PORTS-1:0] sl_err;
  logic [NUM_PORTS-1:0][KEY_W-1:0] sl_key;
  logic irq;
  logic alert_fatal;
  logic alert_recov;

  // Register the reset port once, in a separate flop for each unit, so that the port's
  // input delay never meets a unit's reset tree. Every unit leaves reset one cycle after
  // the port.
  for (genvar copy = 0; copy < NUM_RST; copy++) begin : g_rst
    igp_flop #(
        .WIDTH      (1),
        .RESET_VALUE(1'b0)
    ) u_rst (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (1'b1),
        .o_q    (unit_rst_n[copy])
    );
  end

  // Hold the handshakes, requests, keys and alerts at the ports quiet while the internal
  // reset is low. The units are reset only at the edge after the port reset is first
  // sampled, so in the cycle between they still drive their outputs.
  logic ports_on;

  assign ports_on      = unit_rst_n[RST_PORTS];
  assign o_htrans      = ports_on ? htrans : 2'b00;
  assign o_puf_cs      = ports_on && puf_cs;
  assign o_puf_we      = ports_on && puf_we;
  assign o_puf_wdata   = ports_on ? puf_wdata : '0;
  assign o_puf_pwr_req = ports_on && puf_pwr_req;
  assign o_ro_pwr_req  = ports_on && ro_pwr_req;
  assign o_ro_group    = ports_on ? ro_group : '0;
  assign o_ro_run      = ports_on && ro_run;
  assign o_ro_cs       = ports_on && ro_cs;
  assign o_ro_pair     = ports_on ? ro_pair : '0;
  assign o_ent_req     = ports_on && ent_port_req;
  assign o_sl_ack      = ports_on ? sl_ack : '0;
  assign o_sl_err      = ports_on ? sl_err : '0;
  assign o_sl_key      = ports_on ? sl_key : '0;
  assign o_irq         = ports_on && irq;
  assign o_alert_fatal = ports_on && alert_fatal;
  assign o_alert_recov = ports_on && alert_recov;

  // Gated clocks
  logic [NUM_CG-1:0] cg_en;
  logic [NUM_CG-1:0] unit_busy;
  logic [NUM_CG-1:0] unit_wake;
  logic [NUM_CG-1:0] unit_clk;

  for (genvar unit = 0; unit < NUM_CG; unit++) begin : g_cg
    igp_cg u_cg (
        .i_clk    (i_clk),
        .i_en     (cg_en[unit]),
        .i_test_en(i_cg_test_en),
        .o_clk    (unit_clk[unit])
    );
  end

  // Configuration and control from the register front end
  config_t cfg;
  logic unit_clear;
  logic secret_clear;
  logic datapath_clear;
  logic regs_busy;
  logic dispatch_idle;
  logic zeroize_req;
  logic zeroize_start;
  logic zeroize_active;
  logic fatal;
  logic [NUM_RECOV-1:0] recov_cause;
  logic [NUM_FATAL-1:0] fatal_cause;
  logic recov_new;
  logic [NUM_RECOV-1:0] recov_clear;
  logic [NUM_RECOV-1:0] recov_event;
  logic [NUM_FSM_SRC-1:0] fsm_err;
  logic [NUM_DUP-1:0] fsm_mismatch;
  logic fault_posted;

  // Work RAM clients
  logic [NUM_WRAM_CLIENTS-1:0] wram_req;
  logic [NUM_WRAM_CLIENTS-1:0] wram_we;
  logic [NUM_WRAM_CLIENTS-1:0][WRAM_ADDR_W-1:0] wram_addr;
  logic [NUM_WRAM_CLIENTS-1:0][WRAM_DATA_W-1:0] wram_wdata;
  logic [NUM_WRAM_CLIENTS-1:0][WRAM_DATA_W-1:0] wram_wmask;
  logic [NUM_WRAM_CLIENTS-1:0] wram_gnt;
  logic [WRAM_DATA_W-1:0] wram_rdata;
  logic wram_wipe;
  logic wram_wipe_busy;
  logic wram_range_wipe;
  logic [WRAM_ADDR_W-1:0] wram_range_first;
  logic [WRAM_ADDR_W-1:0] wram_range_last;
  logic wram_range_busy;
  logic wram_range_done;
  logic wram_busy;

  // Entropy clients
  logic [NUM_ENT_CLIENTS-1:0] ent_req;
  logic [NUM_ENT_CLIENTS-1:0] ent_ack;
  logic [31:0] ent_data;
  logic mask_seed;
  logic mask_seed_done;
  logic mask_next;
  logic [PUF_WORD_W-1:0] mask_word;
  logic entropy_busy;

  // Keystream generator
  logic ks_seed;
  logic ks_seed_done;
  logic ks_seeded;
  logic ks_clear;
  logic ks_step;
  logic ks_busy;
  logic [CHI_RAND_W-1:0] chi_rand;
  logic [REFRESH_W-1:0] refresh;
  logic ks_end;
  logic keystream_err;

  // PUF sequencer
  logic puf_start;
  logic puf_store;
  logic puf_done;
  unit_status_e puf_status;
  logic puf_busy;
  logic puf_clk_req;
  logic puf_word_valid;
  logic [PUF_ADDR_W-1:0] puf_word_index;
  logic [PUF_WORD_W-1:0] puf_word_a;
  logic [PUF_WORD_W-1:0] puf_word_b;
  logic [2*PUF_WORD_W-1:0] puf_word_cls;
  logic puf_word_ready;
  logic recov_power;
  logic recov_health;

  // Enrollment engine
  logic enroll_start;
  logic enroll_majority;
  logic enroll_first;
  logic enroll_done;
  logic enroll_busy;
  logic [SYM_INDEX_W-1:0] cw_index;
  logic [RM_N-1:0] cw_bits;
  logic enroll_lane_valid;
  logic [LANE_W-1:0] enroll_lane_a;
  logic [LANE_W-1:0] enroll_lane_b;
  logic enroll_lane_last;

  // Encoder
  logic enc_start;
  encoder_op_e enc_op;
  logic enc_done;
  logic enc_busy;
  logic feed_valid;
  logic [RM_N-1:0] feed_y;
  logic [CLASS_W*RM_N-1:0] feed_cls;
  logic feed_ready;
  logic [SYM_INDEX_W-1:0] cand_index;
  logic [GF_M-1:0] cand_symbol;
  logic cand_bit;
  logic [FEED_INDEX_W-1:0] feed_index;
  logic cand_read;
  logic enc_lane_valid;
  logic [LANE_W-1:0] enc_lane_a;
  logic [LANE_W-1:0] enc_lane_b;
  logic enc_lane_last;

  // Helper-data manager
  logic hlp_start;
  helper_op_e hlp_op;
  logic hlp_done;
  unit_status_e hlp_status;
  code_e hlp_tag_code;
  logic hlp_busy;
  logic hlp_lane_valid;
  logic [LANE_W-1:0] hlp_lane;
  logic hlp_lane_last;
  logic recov_bus;

  // Decoder pair
  logic rm_busy;
  logic rm_clk_req;
  logic gmd_clk_req;
  logic gmd_start;
  logic pass_done;
  logic level_done;
  logic gmd_done;
  logic gmd_fail;
  logic gmd_busy;
  logic [GC_LEVELS*GMD_TRIALS-1:0] gmd_trial_pass;
  logic lockstep_err;
  logic lockstep_defer;

  // Keccak unit
  logic kc_start;
  keccak_mode_e kc_mode;
  keccak_client_e kc_client;
  logic kc_done;
  logic kc_busy;
  logic kc_lane_valid;
  logic [LANE_W-1:0] kc_lane_a;
  logic [LANE_W-1:0] kc_lane_b;
  logic kc_lane_last;
  logic kc_lane_ready;
  logic key_valid;
  logic [KEY_W-1:0] key_bus_a;
  logic [KEY_W-1:0] key_bus_b;
  logic [TAG_W-1:0] tag;
  logic kc_out_valid;
  logic [LANE_W-1:0] kc_out_a;
  logic [LANE_W-1:0] kc_out_b;

  // Vault
  key_dest_e key_dest;
  logic root_clear;
  logic root_promote;
  logic derive_start;
  logic [SLOT_W-1:0] derive_slot;
  logic [3:0] derive_parent;
  logic [POLICY_W-1:0] derive_policy;
  logic [LABEL_W-1:0] derive_label;
  status_e derive_check;
  logic derive_done;
  logic vault_lane_valid;
  logic [LANE_W-1:0] vault_lane_a;
  logic [LANE_W-1:0] vault_lane_b;
  logic vault_lane_last;
  logic root_valid;
  logic [NUM_SLOTS-1:0] slot_valid;
  logic [NUM_SLOTS-1:0] slot_locked;
  logic [NUM_SLOTS-1:0][POLICY_W-1:0] slot_policy;
  logic recov_sideload;
  logic vault_busy;
  logic vault_fsm_busy;
  logic root_stream;
  logic root_stream_done;

  // Public-key engine and the measurement register
  logic pka_start;
  pka_step_e pka_step;
  logic pka_sign;
  pka_hash_e pka_hash;
  logic pka_done;
  unit_status_e pka_status;
  logic [NUM_PKA_CHECKS-1:0][1:0] pka_codes;
  logic pka_busy;
  logic pka_clk_req;
  logic pka_lane_valid;
  logic [LANE_W-1:0] pka_lane;
  logic pka_lane_last;
  logic [OUT_W-1:0] pka_out;
  logic measure_valid;
  logic [LANE_W-1:0] measure_lane;
  logic [MEASURE_W-1:0] measure;

  // Register front end and dispatcher
  igp_regs u_regs (
      .i_clk              (unit_clk[CG_REGS]),
      .i_rst_n            (unit_rst_n[RST_REGS]),
      .i_psel             (i_psel),
      .i_penable          (i_penable),
      .i_pwrite           (i_pwrite),
      .i_paddr            (i_paddr),
      .i_pwdata           (i_pwdata),
      .i_pstrb            (i_pstrb),
      .i_pprot            (i_pprot),
      .o_prdata           (o_prdata),
      .o_pready           (o_pready),
      .o_pslverr          (o_pslverr),
      .o_cfg              (cfg),
      .o_irq              (irq),
      .o_busy             (regs_busy),
      .o_zeroize_req      (zeroize_req),
      .i_zeroize_start    (zeroize_start),
      .i_zeroize_active   (zeroize_active),
      .i_fatal            (fatal),
      .i_recov_cause      (recov_cause),
      .i_fatal_cause      (fatal_cause),
      .i_recov_new        (recov_new),
      .o_recov_clear      (recov_clear),
      .o_dispatch_idle    (dispatch_idle),
      .o_fault_posted     (fault_posted),
      .i_root_valid       (root_valid),
      .i_slot_valid       (slot_valid),
      .i_slot_locked      (slot_locked),
      .i_slot_policy      (slot_policy),
      .o_wram_wipe        (wram_wipe),
      .i_wipe_busy        (wram_wipe_busy),
      .o_mask_seed        (mask_seed),
      .i_mask_seed_done   (mask_seed_done),
      .o_ks_seed          (ks_seed),
      .i_ks_seed_done     (ks_seed_done),
      .o_unit_clear       (unit_clear),
      .o_ks_clear         (ks_end),
      .o_secret_clear     (secret_clear),
      .o_range_wipe       (wram_range_wipe),
      .o_range_first      (wram_range_first),
      .o_range_last       (wram_range_last),
      .i_range_done       (wram_range_done),
      .o_puf_start        (puf_start),
      .o_puf_store        (puf_store),
      .i_puf_done         (puf_done),
      .i_puf_status       (puf_status),
      .i_puf_busy         (puf_busy),
      .o_enroll_start     (enroll_start),
      .o_enroll_majority  (enroll_majority),
      .o_enroll_first     (enroll_first),
      .i_enroll_done      (enroll_done),
      .i_enroll_busy      (enroll_busy),
      .o_enc_start        (enc_start),
      .o_enc_op           (enc_op),
      .i_enc_done         (enc_done),
      .i_enc_busy         (enc_busy),
      .o_hlp_start        (hlp_start),
      .o_hlp_op           (hlp_op),
      .i_hlp_done         (hlp_done),
      .i_hlp_status       (hlp_status),
      .i_hlp_tag_code     (hlp_tag_code),
      .i_hlp_busy         (hlp_busy),
      .o_gmd_start        (gmd_start),
      .i_pass_done        (pass_done),
      .i_level_done       (level_done),
      .i_gmd_done         (gmd_done),
      .i_gmd_fail         (gmd_fail),
      .i_gmd_busy         (gmd_busy),
      .i_rm_busy          (rm_busy),
      .i_lockstep_err     (lockstep_err),
      .i_keystream_err    (keystream_err),
      .o_lockstep_defer   (lockstep_defer),
      .o_kc_start         (kc_start),
      .o_kc_mode          (kc_mode),
      .o_kc_client        (kc_client),
      .i_kc_done          (kc_done),
      .i_kc_busy          (kc_busy),
      .o_key_dest         (key_dest),
      .o_root_clear       (root_clear),
      .o_root_promote     (root_promote),
      .o_derive_start     (derive_start),
      .o_derive_slot      (derive_slot),
      .o_derive_parent    (derive_parent),
      .o_derive_policy    (derive_policy),
      .o_derive_label     (derive_label),
      .i_derive_check     (derive_check),
      .i_derive_done      (derive_done),
      .i_vault_fsm_busy   (vault_fsm_busy),
      .o_root_stream      (root_stream),
      .i_root_stream_done (root_stream_done),
      .o_pka_start        (pka_start),
      .o_pka_step         (pka_step),
      .o_pka_sign         (pka_sign),
      .o_pka_hash         (pka_hash),
      .i_pka_done         (pka_done),
      .i_pka_status       (pka_status),
      .i_pka_codes        (pka_codes),
      .i_pka_busy         (pka_busy),
      .i_pka_out          (pka_out),
      .i_measure_valid    (measure_valid),
      .i_measure_lane     (measure_lane),
      .o_measure          (measure),
      .o_fsm_err          (fsm_err[FS_REGS]),
      .o_fsm_mismatch     (fsm_mismatch[DUP_DISPATCH])
  );

  // Alerts, zeroize and clock enables
  igp_alert_pwr u_alert_pwr (
      .i_clk           (i_clk),
      .i_rst_n         (unit_rst_n[RST_ALERT]),
      .i_cg_test_en    (i_cg_test_en),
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
      .i_wipe_busy     (wram_wipe_busy),
      .i_dispatch_idle (dispatch_idle),
      .o_zeroize_start (zeroize_start),
      .o_zeroize_active(zeroize_active),
      .o_recov_cause   (recov_cause),
      .o_fatal_cause   (fatal_cause),
      .o_recov_new     (recov_new),
      .o_alert_recov   (alert_recov),
      .o_alert_fatal   (alert_fatal),
      .o_fatal         (fatal),
      .o_fsm_err       (fsm_err[FS_ALERT])
  );

  // Work RAM
  igp_wram u_wram (
      .i_clk        (unit_clk[CG_WRAM]),
      .i_rst_n      (unit_rst_n[RST_WRAM]),
      .i_wipe       (wram_wipe | zeroize_start),
      .o_wipe_busy  (wram_wipe_busy),
      .i_range_wipe (wram_range_wipe),
      .i_range_first(wram_range_first),
      .i_range_last (wram_range_last),
      .o_range_busy (wram_range_busy),
      .o_range_done (wram_range_done),
      .i_req        (wram_req),
      .i_we         (wram_we),
      .i_addr       (wram_addr),
      .i_wdata      (wram_wdata),
      .i_wmask      (wram_wmask),
      .o_gnt        (wram_gnt),
      .o_rdata      (wram_rdata),
      .o_busy       (wram_busy),
      .o_fsm_err    (fsm_err[FS_WRAM])
  );

  // The response clear reaches every unit that may hold r, its shares, its counts or a codeword
  assign datapath_clear = unit_clear | secret_clear;

  // Entropy port and share mask generator
  igp_entropy u_entropy (
      .i_clk        (unit_clk[CG_ENTROPY]),
      .i_rst_n      (unit_rst_n[RST_ENTROPY]),
      .i_clear      (unit_clear),
      .o_ent_req    (ent_port_req),
      .i_ent_ack    (i_ent_ack),
      .i_ent_data   (i_ent_data),
      .i_req        (ent_req),
      .o_ack        (ent_ack),
      .o_data       (ent_data),
      .i_seed       (mask_seed),
      .o_seed_done  (mask_seed_done),
      .i_mask_next  (mask_next),
      .o_mask       (mask_word),
      .o_busy       (entropy_busy),
      .o_fsm_err    (fsm_err[FS_ENTROPY])
  );

  // Keystream generator for the Keccak unit's masking. It steps in every cycle of a Keccak
  // operation, and is cleared with the unit, at the end of a derive and after the last
  // Keccak operation of an attest command. Its check flag runs on the ungated clock, like
  // the lockstep flag.
  assign ks_step  = kc_busy;
  assign ks_clear = unit_clear | ks_end;

  igp_keystream u_keystream (
      .i_clk      (unit_clk[CG_KECCAK]),
      .i_flag_clk (i_clk),
      .i_rst_n    (unit_rst_n[RST_KEYSTREAM]),
      .i_clear    (ks_clear),
      .i_seed     (ks_seed),
      .o_seed_done(ks_seed_done),
      .o_seeded   (ks_seeded),
      .o_ent_req  (ent_req[EC_KEYSTREAM]),
      .i_ent_ack  (ent_ack[EC_KEYSTREAM]),
      .i_ent_data (ent_data),
      .i_step     (ks_step),
      .o_chi_rand (chi_rand),
      .o_refresh  (refresh),
      .o_busy     (ks_busy),
      .o_check_err(keystream_err),
      .o_fsm_err  (fsm_err[FS_KEYSTREAM])
  );

  // PUF sequencer. Its acknowledge synchronizers run on the ungated clock.
  igp_puf_seq u_puf_seq (
      .i_clk          (unit_clk[CG_PUF]),
      .i_sync_clk     (i_clk),
      .i_rst_n        (unit_rst_n[RST_PUF]),
      .i_cfg          (cfg),
      .i_clear        (datapath_clear),
      .i_start        (puf_start),
      .i_store        (puf_store),
      .o_busy         (puf_busy),
      .o_clk_req      (puf_clk_req),
      .o_done         (puf_done),
      .o_status       (puf_status),
      .o_word_valid   (puf_word_valid),
      .o_word_index   (puf_word_index),
      .o_word_a       (puf_word_a),
      .o_word_b       (puf_word_b),
      .o_word_cls     (puf_word_cls),
      .i_word_ready   (puf_word_ready),
      .o_mask_next    (mask_next),
      .i_mask         (mask_word),
      .o_ram_req      (wram_req[WC_PUF]),
      .o_ram_we       (wram_we[WC_PUF]),
      .o_ram_addr     (wram_addr[WC_PUF]),
      .o_ram_wdata    (wram_wdata[WC_PUF]),
      .o_ram_wmask    (wram_wmask[WC_PUF]),
      .i_ram_gnt      (wram_gnt[WC_PUF]),
      .o_ent_req      (ent_req[EC_RO]),
      .i_ent_ack      (ent_ack[EC_RO]),
      .i_ent_data     (ent_data),
      .o_puf_cs       (puf_cs),
      .o_puf_we       (puf_we),
      .o_puf_addr     (o_puf_addr),
      .o_puf_wdata    (puf_wdata),
      .i_puf_rdata    (i_puf_rdata),
      .o_puf_pwr_req  (puf_pwr_req),
      .i_puf_pwr_ack  (i_puf_pwr_ack),
      .o_ro_pwr_req   (ro_pwr_req),
      .i_ro_pwr_ack   (i_ro_pwr_ack),
      .o_ro_group     (ro_group),
      .o_ro_run       (ro_run),
      .o_ro_cs        (ro_cs),
      .o_ro_pair      (ro_pair),
      .i_ro_rdata     (i_ro_rdata),
      .o_recov_power  (recov_power),
      .o_recov_health (recov_health),
      .o_fsm_err      (fsm_err[FS_PUF])
  );

  // Enrollment engine
  igp_enroll u_enroll (
      .i_clk          (unit_clk[CG_ENROLL]),
      .i_rst_n        (unit_rst_n[RST_ENROLL]),
      .i_clear        (datapath_clear),
      .i_start        (enroll_start),
      .i_majority     (enroll_majority),
      .i_first        (enroll_first),
      .i_ro           (cfg.ro_source),
      .o_busy         (enroll_busy),
      .o_done         (enroll_done),
      .i_word_valid   (puf_word_valid),
      .i_word_index   (puf_word_index),
      .i_word_a       (puf_word_a),
      .i_word_b       (puf_word_b),
      .i_word_cls     (puf_word_cls),
      .o_word_ready   (puf_word_ready),
      .o_ram_req      (wram_req[WC_ENROLL]),
      .o_ram_we       (wram_we[WC_ENROLL]),
      .o_ram_addr     (wram_addr[WC_ENROLL]),
      .o_ram_wdata    (wram_wdata[WC_ENROLL]),
      .o_ram_wmask    (wram_wmask[WC_ENROLL]),
      .i_ram_gnt      (wram_gnt[WC_ENROLL]),
      .i_ram_rdata    (wram_rdata),
      .o_ent_req      (ent_req[EC_ENROLL]),
      .i_ent_ack      (ent_ack[EC_ENROLL]),
      .i_ent_data     (ent_data),
      .o_cw_index     (cw_index),
      .i_cw_bits      (cw_bits),
      .o_lane_valid   (enroll_lane_valid),
      .o_lane_a       (enroll_lane_a),
      .o_lane_b       (enroll_lane_b),
      .o_lane_last    (enroll_lane_last),
      .i_lane_ready   (kc_lane_ready && (kc_client == KC_ENROLL)),
      .i_refresh      (refresh),
      .i_refresh_valid(ks_step),
      .o_fsm_err      (fsm_err[FS_ENROLL])
  );

  // Encoder
  igp_encoder u_encoder (
      .i_clk          (unit_clk[CG_ENCODER]),
      .i_rst_n        (unit_rst_n[RST_ENCODER]),
      .i_clear        (datapath_clear),
      .i_start        (enc_start),
      .i_op           (enc_op),
      .o_busy         (enc_busy),
      .o_done         (enc_done),
      .o_ent_req      (ent_req[EC_ENCODER]),
      .i_ent_ack      (ent_ack[EC_ENCODER]),
      .i_ent_data     (ent_data),
      .i_cw_index     (cw_index),
      .o_cw_bits      (cw_bits),
      .o_ram_req      (wram_req[WC_ENCODER]),
      .o_ram_we       (wram_we[WC_ENCODER]),
      .o_ram_addr     (wram_addr[WC_ENCODER]),
      .o_ram_wdata    (wram_wdata[WC_ENCODER]),
      .o_ram_wmask    (wram_wmask[WC_ENCODER]),
      .i_ram_gnt      (wram_gnt[WC_ENCODER]),
      .i_ram_rdata    (wram_rdata),
      .o_feed_valid   (feed_valid),
      .o_feed_y       (feed_y),
      .o_feed_cls     (feed_cls),
      .o_feed_index   (feed_index),
      .i_feed_ready   (feed_ready),
      .i_level_done   (level_done),
      .o_cand_index   (cand_index),
      .i_cand_symbol  (cand_symbol),
      .i_cand_bit     (cand_bit),
      .o_cand_read    (cand_read),
      .o_lane_valid   (enc_lane_valid),
      .o_lane_a       (enc_lane_a),
      .o_lane_b       (enc_lane_b),
      .o_lane_last    (enc_lane_last),
      .i_lane_ready   (kc_lane_ready && (kc_client == KC_ENCODER)),
      .i_refresh      (refresh),
      .i_refresh_valid(ks_step),
      .o_fsm_err      (fsm_err[FS_ENCODER])
  );

  // Helper-data manager
  igp_helper u_helper (
      .i_clk         (unit_clk[CG_HELPER]),
      .i_rst_n       (unit_rst_n[RST_HELPER]),
      .i_cfg         (cfg),
      .i_clear       (unit_clear),
      .i_start       (hlp_start),
      .i_op          (hlp_op),
      .o_busy        (hlp_busy),
      .o_done        (hlp_done),
      .o_status      (hlp_status),
      .o_tag_code    (hlp_tag_code),
      .i_tag         (tag),
      .o_ram_req     (wram_req[WC_HELPER]),
      .o_ram_we      (wram_we[WC_HELPER]),
      .o_ram_addr    (wram_addr[WC_HELPER]),
      .o_ram_wdata   (wram_wdata[WC_HELPER]),
      .o_ram_wmask   (wram_wmask[WC_HELPER]),
      .i_ram_gnt     (wram_gnt[WC_HELPER]),
      .i_ram_rdata   (wram_rdata),
      .o_lane_valid  (hlp_lane_valid),
      .o_lane        (hlp_lane),
      .o_lane_last   (hlp_lane_last),
      .i_lane_ready  (kc_lane_ready && (kc_client == KC_HELPER)),
      .o_haddr       (o_haddr),
      .o_htrans      (htrans),
      .o_hwrite      (o_hwrite),
      .o_hsize       (o_hsize),
      .o_hburst      (o_hburst),
      .o_hprot       (o_hprot),
      .o_hmastlock   (o_hmastlock),
      .o_hwdata      (o_hwdata),
      .i_hrdata      (i_hrdata),
      .i_hready      (i_hready),
      .i_hresp       (i_hresp),
      .o_recov_bus   (recov_bus),
      .o_fsm_err     (fsm_err[FS_HELPER])
  );

  // RM decoder and GMD sequencer, each in two copies in delayed lockstep
  igp_dec_pair u_pair (
      .i_rm_clk      (unit_clk[CG_RM]),
      .i_gmd_clk     (unit_clk[CG_GMD]),
      .i_flag_clk    (i_clk),
      .i_rst_n       (unit_rst_n[RST_PAIR]),
      .i_clear       (datapath_clear),
      .i_feed_valid  (feed_valid),
      .i_feed_y      (feed_y),
      .i_feed_cls    (feed_cls),
      .i_feed_index  (feed_index),
      .o_feed_ready  (feed_ready),
      .i_gmd_start   (gmd_start),
      .i_cand_index  (cand_index),
      .i_cand_read   (cand_read),
      .o_cand_symbol (cand_symbol),
      .o_cand_bit    (cand_bit),
      .o_rm_busy     (rm_busy),
      .o_gmd_busy    (gmd_busy),
      .o_pass_done   (pass_done),
      .o_level_done  (level_done),
      .o_gmd_done    (gmd_done),
      .o_gmd_fail    (gmd_fail),
      .o_trial_pass  (gmd_trial_pass),
      .o_rm_clk_req  (rm_clk_req),
      .o_gmd_clk_req (gmd_clk_req),
      .o_lockstep_err(lockstep_err),
      .o_rm_fsm_err  (fsm_err[FS_RM]),
      .o_gmd_fsm_err (fsm_err[FS_GMD])
  );

  // Keccak lane source
  always_comb begin
    kc_lane_valid = 1'b0;
    kc_lane_a = '0;
    kc_lane_b = '0;
    kc_lane_last = 1'b0;
    case (kc_client)
      KC_ENROLL: begin
        kc_lane_valid = enroll_lane_valid;
        kc_lane_a = enroll_lane_a;
        kc_lane_b = enroll_lane_b;
        kc_lane_last = enroll_lane_last;
      end
      KC_ENCODER: begin
        kc_lane_valid = enc_lane_valid;
        kc_lane_a = enc_lane_a;
        kc_lane_b = enc_lane_b;
        kc_lane_last = enc_lane_last;
      end
      KC_HELPER: begin
        kc_lane_valid = hlp_lane_valid;
        kc_lane_a = hlp_lane;
        kc_lane_last = hlp_lane_last;
      end
      KC_VAULT: begin
        kc_lane_valid = vault_lane_valid;
        kc_lane_a = vault_lane_a;
        kc_lane_b = vault_lane_b;
        kc_lane_last = vault_lane_last;
      end
      KC_PKA: begin
        kc_lane_valid = pka_lane_valid;
        kc_lane_a = pka_lane;
        kc_lane_last = pka_lane_last;
      end
      default: begin
        kc_lane_valid = 1'b0;
      end
    endcase
  end

  // Keccak unit
  igp_keccak u_keccak (
      .i_clk        (unit_clk[CG_KECCAK]),
      .i_rst_n      (unit_rst_n[RST_KECCAK]),
      .i_clear      (unit_clear),
      .i_start      (kc_start),
      .i_mode       (kc_mode),
      .o_busy       (kc_busy),
      .o_done       (kc_done),
      .i_lane_valid (kc_lane_valid),
      .i_lane_a     (kc_lane_a),
      .i_lane_b     (kc_lane_b),
      .i_lane_last  (kc_lane_last),
      .o_lane_ready (kc_lane_ready),
      .i_rand       (chi_rand),
      .o_key_valid  (key_valid),
      .o_key_a      (key_bus_a),
      .o_key_b      (key_bus_b),
      .o_tag        (tag),
      .o_out_valid  (kc_out_valid),
      .o_out_a      (kc_out_a),
      .o_out_b      (kc_out_b),
      .o_fsm_err    (fsm_err[FS_KECCAK])
  );

  // Key vault
  igp_vault u_vault (
      .i_clk           (unit_clk[CG_VAULT]),
      .i_rst_n         (unit_rst_n[RST_VAULT]),
      .i_zeroize       (zeroize_active),
      .i_key_valid     (key_valid),
      .i_key_a         (key_bus_a),
      .i_key_b         (key_bus_b),
      .i_key_dest      (key_dest),
      .i_root_clear    (root_clear),
      .i_root_promote  (root_promote),
      .i_derive_start  (derive_start),
      .i_derive_slot   (derive_slot),
      .i_derive_parent (derive_parent),
      .i_derive_policy (derive_policy),
      .i_derive_label  (derive_label),
      .o_derive_check  (derive_check),
      .o_derive_done   (derive_done),
      .i_root_stream   (root_stream),
      .o_root_stream_done(root_stream_done),
      .o_lane_valid    (vault_lane_valid),
      .o_lane_a        (vault_lane_a),
      .o_lane_b        (vault_lane_b),
      .o_lane_last     (vault_lane_last),
      .i_lane_ready    (kc_lane_ready && (kc_client == KC_VAULT)),
      .i_refresh       (refresh),
      .i_refresh_valid (ks_step),
      .i_sl_req        (i_sl_req),
      .i_sl_slot       (i_sl_slot),
      .o_sl_ack        (sl_ack),
      .o_sl_err        (sl_err),
      .o_sl_key        (sl_key),
      .o_root_valid    (root_valid),
      .o_slot_valid    (slot_valid),
      .o_slot_locked   (slot_locked),
      .o_slot_policy   (slot_policy),
      .o_recov_sideload(recov_sideload),
      .o_busy          (vault_busy),
      .o_fsm_busy      (vault_fsm_busy),
      .o_fsm_err       (fsm_err[FS_VAULT]),
      .o_fsm_mismatch  (fsm_mismatch[DUP_VAULT])
  );

  // Public-key engine. It takes the zeroize like the vault, so its registers clear in the
  // zeroize's first cycle.
  igp_pka u_pka (
      .i_clk          (unit_clk[CG_PKA]),
      .i_rst_n        (unit_rst_n[RST_PKA]),
      .i_clear        (unit_clear),
      .i_zeroize      (zeroize_active),
      .i_start        (pka_start),
      .i_step         (pka_step),
      .i_sign         (pka_sign),
      .i_hash         (pka_hash),
      .o_done         (pka_done),
      .o_status       (pka_status),
      .o_codes        (pka_codes),
      .o_busy         (pka_busy),
      .i_measure      (measure),
      .i_label        (derive_label),
      .o_lane_valid   (pka_lane_valid),
      .o_lane         (pka_lane),
      .o_lane_last    (pka_lane_last),
      .i_lane_ready   (kc_lane_ready && (kc_client == KC_PKA)),
      .i_out_valid    (kc_out_valid),
      .i_out_a        (kc_out_a),
      .i_out_b        (kc_out_b),
      .o_measure_valid(measure_valid),
      .o_measure_lane (measure_lane),
      .o_ent_req      (ent_req[EC_PKA]),
      .i_ent_ack      (ent_ack[EC_PKA]),
      .i_ent_data     (ent_data),
      .o_wram_req     (wram_req[WC_PKA]),
      .o_wram_we      (wram_we[WC_PKA]),
      .o_wram_addr    (wram_addr[WC_PKA]),
      .o_wram_wdata   (wram_wdata[WC_PKA]),
      .o_wram_wmask   (wram_wmask[WC_PKA]),
      .i_wram_gnt     (wram_gnt[WC_PKA]),
      .i_wram_rdata   (wram_rdata),
      .o_out          (pka_out),
      .o_fsm_err      (fsm_err[FS_PKA]),
      .o_clk_req      (pka_clk_req)
  );

  // Recoverable alert events
  always_comb begin
    recov_event = '0;
    recov_event[RECOV_POWER] = recov_power;
    recov_event[RECOV_HEALTH] = recov_health;
    recov_event[RECOV_BUS] = recov_bus;
    recov_event[RECOV_SIDELOAD] = recov_sideload;
  end

  // Clock enables: a unit runs while busy and in the cycle it is started or cleared,
  // and the PUF sequencer also while either synchronized power acknowledge is high and
  // until the off-time of both domains is over
  always_comb begin
    unit_busy = '0;
    unit_wake = '0;

    unit_busy[CG_REGS] = regs_busy;
    unit_wake[CG_REGS] = i_psel | zeroize_start | zeroize_active | recov_new | fatal;

    unit_busy[CG_PUF] = puf_busy;
    unit_wake[CG_PUF] = puf_start | datapath_clear | puf_clk_req;

    unit_busy[CG_ENROLL] = enroll_busy;
    unit_wake[CG_ENROLL] = enroll_start | datapath_clear;

    unit_busy[CG_ENCODER] = enc_busy;
    unit_wake[CG_ENCODER] = enc_start | datapath_clear;

    unit_busy[CG_HELPER] = hlp_busy;
    unit_wake[CG_HELPER] = hlp_start | unit_clear;

    unit_busy[CG_RM] = rm_clk_req;
    unit_wake[CG_RM] = feed_valid | datapath_clear;

    unit_busy[CG_GMD] = gmd_clk_req;
    unit_wake[CG_GMD] = gmd_start | cand_read | datapath_clear;

    unit_busy[CG_KECCAK] = kc_busy | ks_busy;
    unit_wake[CG_KECCAK] = kc_start | unit_clear | ks_seed | ks_clear;

    unit_busy[CG_VAULT] = vault_busy;
    unit_wake[CG_VAULT] = (|i_sl_req) | key_valid | derive_start | root_clear | root_promote |
        root_stream | root_stream_done | zeroize_active;

    unit_busy[CG_WRAM] = wram_busy;
    unit_wake[CG_WRAM] = (|wram_req) | wram_wipe | wram_range_wipe | zeroize_start;

    unit_busy[CG_ENTROPY] = entropy_busy;
    unit_wake[CG_ENTROPY] = (|ent_req) | mask_seed | mask_next | unit_clear;

    unit_busy[CG_PKA] = pka_busy;
    unit_wake[CG_PKA] = pka_start | pka_clk_req | unit_clear | zeroize_active;
  end

  logic [GC_LEVELS*GMD_TRIALS-1:0] unused_trial_pass;
  assign unused_trial_pass = gmd_trial_pass;

`ifndef SYNTHESIS
  // Antecedents that span an edge also check the reset, because a reset held low for one
  // edge only has risen again before the assertions run at that edge

  // Checks start after the first clock edge, before which no register has been reset
  logic check_armed;
  initial check_armed = 1'b0;
  always @(posedge i_clk) check_armed <= 1'b1;

  // Checks of the units follow the internal reset, which all copies carry alike
  logic check_rst_n;

  assign check_rst_n = unit_rst_n[RST_REGS];

  // The ports stay quiet while the internal reset is low and in the cycle after it, in
  // which every unit holds its reset values
  property p_quiet_in_reset;
    @(posedge i_clk) (check_armed && ($past(
        !i_rst_n
    ) || $past(
        !i_rst_n, 2
    ))) |-> (!o_pready && !o_pslverr && (o_prdata == '0) && (o_htrans == 2'b00) && !o_puf_pwr_req &&
             !o_puf_cs && !o_puf_we && (o_puf_wdata == '0) && !o_ro_pwr_req && !o_ro_run && !o_ro_cs
             && (o_ro_group == '0) && (o_ro_pair == '0) && !o_ent_req && (o_sl_ack == '0) &&
             (o_sl_err == '0) && (o_sl_key == '0) && !o_irq && !o_alert_fatal && !o_alert_recov);
  endproperty
  a_quiet_in_reset : assert property (p_quiet_in_reset);

  // Only one power domain is requested at a time
  a_one_domain :
  assert property (@(posedge i_clk) disable iff (!check_rst_n) !(o_puf_pwr_req && o_ro_pwr_req));

  // Sideload keys are zero outside the acknowledge cycle
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_sl_check
    a_key_only_on_ack :
    assert property (@(posedge i_clk) disable iff (!check_rst_n) !o_sl_ack[port] |-> (o_sl_key[port] == '0));
  end

  // Count the cycles since the first of the KDF's last response lane and the response
  // clear. The count saturates, so the first of the two in a command starts it.
  localparam int unsigned CLEAR_LIMIT = 5;
  localparam int unsigned RANGE_LIMIT = CLEAR_LIMIT + 1 + ENROLL_SECRET_LAST - SECRET_ROW0 + 1;
  localparam int unsigned SINCE_W = 9;

  logic kdf_last_lane;
  logic clear_wait_r;
  logic [SINCE_W-1:0] since_lane_r;

  assign kdf_last_lane = kc_lane_valid && kc_lane_ready && kc_lane_last && (kc_mode == KM_KDF);

  always_ff @(posedge i_clk) begin
    if (!check_rst_n || zeroize_active) begin
      clear_wait_r <= 1'b0;
      since_lane_r <= '1;
    end else begin
      if (kdf_last_lane && !secret_clear) begin
        clear_wait_r <= 1'b1;
      end else if (secret_clear) begin
        clear_wait_r <= 1'b0;
      end
      if ((kdf_last_lane || secret_clear) && (since_lane_r == '1)) begin
        since_lane_r <= SINCE_W'(1);
      end else if (since_lane_r != '1) begin
        since_lane_r <= since_lane_r + 1'b1;
      end
    end
  end

  // Steps of an attest command, whose wipe of every row follows the engine's program
  logic attest_steps;

  assign attest_steps = u_regs.u_dispatch.step_r.attest;

  // Window state of the dispatcher, for the response clear checks below
  logic window_in;
  logic window_post;
  logic window_fault;
  logic busy_clear_r;

  assign window_in = u_regs.u_dispatch.u_seq.in_window;
  assign window_post = u_regs.u_dispatch.u_seq.i_step_en && u_regs.u_dispatch.u_seq.window_end;
  assign window_fault = u_regs.u_dispatch.u_seq.window_fault;

  // Note a response clear that found a unit busy, until the window is left
  always_ff @(posedge i_clk) begin
    if (!check_rst_n) begin
      busy_clear_r <= 1'b0;
    end else begin
      busy_clear_r <= window_in && (busy_clear_r || (secret_clear &&
          (puf_busy || enroll_busy || enc_busy || rm_busy || gmd_busy)));
    end
  end

  // The response clear comes within its bound of the last response lane, with the ranged
  // wipe. It finds every unit that holds the response idle, except when the rebuild's
  // scheduled end count comes before the rebuild ends. That happens only inside a
  // reconstruct window whose schedule is off, and the window then ends with ERR_FAULT.
  a_clear_in_time :
  assert property (@(posedge i_clk) disable iff (!check_rst_n || zeroize_active)
      clear_wait_r |-> (since_lane_r <= SINCE_W'(CLEAR_LIMIT)));
  a_clear_with_wipe :
  assert property (@(posedge i_clk) disable iff (!check_rst_n || zeroize_active)
      secret_clear |-> wram_range_wipe);
  a_clear_units_idle :
  assert property (@(posedge i_clk) disable iff (!check_rst_n)
      secret_clear && (puf_busy || enroll_busy || enc_busy || rm_busy || gmd_busy) |->
      window_in);
  a_busy_clear_faults :
  assert property (@(posedge i_clk) disable iff (!check_rst_n)
      busy_clear_r && window_post |-> window_fault);

  // The ranged wipe runs once and is over within its bound of the first of the last
  // response lane and the response clear, and before the record goes to the NVM
  a_range_once :
  assert property (@(posedge i_clk) disable iff (!check_rst_n || zeroize_active)
      wram_range_wipe |-> !wram_range_busy);
  a_range_in_time :
  assert property (@(posedge i_clk) disable iff (!check_rst_n || zeroize_active)
      wram_range_busy && !attest_steps |-> (since_lane_r <= SINCE_W'(RANGE_LIMIT)));
  a_store_after_wipe :
  assert property (@(posedge i_clk) disable iff (!check_rst_n)
      o_hwrite && (o_htrans != 2'b00) |-> !wram_range_busy);

  // Both copies see every use of a copy A output, so each decoder clock runs in the cycle
  // of the use and for the pair's delay after it
  logic feed_take;

  assign feed_take = feed_valid && feed_ready;

  a_rm_clock_at_feed :
  assert property (@(posedge i_clk) disable iff (!check_rst_n)
      check_rst_n && feed_take |-> cg_en[CG_RM] ##1 cg_en[CG_RM] [* PAIR_DELAY]);
  a_gmd_clock_at_done :
  assert property (@(posedge i_clk) disable iff (!check_rst_n)
      check_rst_n && gmd_done |-> cg_en[CG_GMD] ##1 cg_en[CG_GMD] [* PAIR_DELAY]);
  a_gmd_clock_at_read :
  assert property (@(posedge i_clk) disable iff (!check_rst_n)
      check_rst_n && cand_read |-> cg_en[CG_GMD] ##1 cg_en[CG_GMD] [* PAIR_DELAY]);
  a_gmd_clock_at_level :
  assert property (@(posedge i_clk) disable iff (!check_rst_n)
      check_rst_n && level_done |-> cg_en[CG_GMD] ##1 cg_en[CG_GMD] [* PAIR_DELAY]);

  // The Keccak unit and copy A of the RM decoder are idle while the dispatcher is idle
  // and in its drain after a zeroize clear, the only states in which it reads the units'
  // busy flags. The equivalence proof of mutant row M129 takes this as given.
  a_kc_rm_idle_in_wait :
  assert property (@(posedge i_clk) disable iff (!check_rst_n)
      u_regs.u_dispatch.state_r[igp_dispatch_pkg::S_IDLE] ||
      u_regs.u_dispatch.state_r[igp_dispatch_pkg::S_Z_DRAIN] |-> !kc_busy && !rm_busy);

  // The PUF sequencer's clock takes the edge at the end of every cycle with either
  // synchronized power acknowledge high, so its off counters see every acknowledge,
  // one cycle long or not, whether or not a readout runs
  a_puf_clock_at_ack :
  assert property (@(posedge i_clk) disable iff (!check_rst_n)
      u_puf_seq.u_sram_hs.ack_sync || u_puf_seq.u_ro_hs.ack_sync |-> cg_en[CG_PUF]);

  // Copy B takes its level-1 symbol through the candidate index delayed on the GMD clock,
  // so that clock runs with every level-2 transfer as well
  a_gmd_clock_at_level2 :
  assert property (@(posedge i_clk) disable iff (!check_rst_n)
      check_rst_n && feed_take && (feed_index >= FEED_INDEX_W'(RS_N)) |->
      cg_en[CG_GMD] ##1 cg_en[CG_GMD] [* PAIR_DELAY]);

  // The level-2 blocks move only after the level-1 done, and the pass pulse follows the
  // last level-1 transfer
  logic level_seen_r;

  always_ff @(posedge i_clk) begin
    if (!check_rst_n || datapath_clear) begin
      level_seen_r <= 1'b0;
    end else if (level_done) begin
      level_seen_r <= 1'b1;
    end
  end

  a_level2_after_done :
  assert property (@(posedge i_clk) disable iff (!check_rst_n)
      feed_take && (feed_index >= FEED_INDEX_W'(RS_N)) |-> level_seen_r);
  a_pass_after_last :
  assert property (@(posedge i_clk) disable iff (!check_rst_n)
      check_rst_n && feed_take && (feed_index == FEED_INDEX_W'(RS_N - 1)) && !datapath_clear |=>
      pass_done);

  // The response clear never cuts off copy B before it repeats a candidate read
  a_clear_after_reads :
  assert property (@(posedge i_clk) disable iff (!check_rst_n)
      check_rst_n && cand_read |-> ##1 !secret_clear [* PAIR_DELAY]);

  // Nothing is fed to the decoder pair and no GMD start comes in the three cycles after a
  // clear of the pair or a reset, which the pair's lockstep proofs take as given
  localparam int unsigned PAIR_SETTLE = 3;

  logic [1:0] pair_settle_r;

  always_ff @(posedge i_clk) begin
    if (!check_rst_n || datapath_clear) begin
      pair_settle_r <= '0;
    end else if (pair_settle_r != 2'(PAIR_SETTLE)) begin
      pair_settle_r <= pair_settle_r + 1'b1;
    end
  end

  a_pair_idle_after_clear :
  assert property (@(posedge i_clk) disable iff (!check_rst_n)
      check_armed && check_rst_n && !datapath_clear && (pair_settle_r != 2'(PAIR_SETTLE)) |->
      !feed_valid && !gmd_start);

  // The Keccak unit starts only with a seeded generator, and takes every lane in a cycle in
  // which the generator steps, so each lane gets its own refresh word
  a_kc_start_seeded :
  assert property (@(posedge i_clk) disable iff (!check_rst_n) kc_start |-> ks_seeded);
  a_lane_while_stepping :
  assert property (@(posedge i_clk) disable iff (!check_rst_n)
      kc_lane_valid && kc_lane_ready |-> ks_step && ks_seeded && !ks_busy);

  // Every busy cycle of the Keccak unit steps a seeded generator, so no mask is used twice
  a_busy_steps :
  assert property (@(posedge i_clk) disable iff (!check_rst_n)
      kc_busy |-> ks_seeded && !ks_busy && !ks_seed);

  // The generator state moves only in a Keccak operation, a seed or a clear
  a_keystream_frozen :
  assert property (@(posedge i_clk) disable iff (!check_rst_n)
      check_rst_n && !kc_busy && !ks_busy && !ks_seed && !ks_clear |=> $stable(
      u_keystream.state_r
  ));

  // The seed done is one pulse
  a_seed_done_pulse :
  assert property (@(posedge i_clk) disable iff (!check_rst_n)
      check_rst_n && ks_seed_done |=> !ks_seed_done);

  // No seed outlives its command
  a_keystream_cleared :
  assert property (@(posedge i_clk) disable iff (!check_rst_n) check_rst_n && ks_clear |=> !ks_seeded);
  a_idle_unseeded :
  assert property (@(posedge i_clk) disable iff (!check_rst_n) dispatch_idle |-> !ks_seeded);

  // Keystream check. A busy Keccak cycle without a seeded generator, or a step whose used
  // bits are all zero, is a keystream fault. Outside a timed window it sets
  // ALERT_CAUSE.keystream and the fatal alert in the second cycle after the faulty cycle,
  // and the zeroize starts with them. Outside a window the Keccak unit runs only in an enroll or a
  // derive, or after a post that ended a window, so the deferral stays low until the alert.
  logic keystream_fault;

  assign keystream_fault = kc_busy && (!ks_seeded || ((chi_rand == '0) && (refresh == '0)));

  a_keystream_alert :
  assert property (@(posedge i_clk) disable iff (!check_rst_n)
      check_rst_n && keystream_fault && !lockstep_defer |->
      ##2 (fatal_cause[FATAL_KEYSTREAM] && o_alert_fatal));

  // Inside a window the fault waits for the post at the end count, which then posts
  // ERR_FAULT and loads no root key
  a_keystream_window_fault :
  assert property (@(posedge i_clk) disable iff (!check_rst_n)
      keystream_err && window_post |-> window_fault);
  a_keystream_no_root :
  assert property (@(posedge i_clk) disable iff (!check_rst_n)
      check_rst_n && keystream_err |=> !root_promote);

  // No other client uses the work RAM or the entropy port during an attest command, and
  // only the engine's own steps start it
  a_engine_wram_alone :
  assert property (@(posedge i_clk) disable iff (!check_rst_n)
      attest_steps |-> ((wram_req & ~(NUM_WRAM_CLIENTS'(1) << WC_PKA)) == '0) &&
      ((ent_req & ~((NUM_ENT_CLIENTS'(1) << EC_PKA) | (NUM_ENT_CLIENTS'(1) << EC_KEYSTREAM))) ==
       '0));
  a_engine_start_in_steps :
  assert property (@(posedge i_clk) disable iff (!check_rst_n)
      pka_start || root_stream |-> attest_steps);

  // The root stream's done lasts one cycle, because the vault's clock runs in its done
  // cycle
  a_root_done_pulse :
  assert property (@(posedge i_clk) disable iff (!check_rst_n)
      root_stream_done |=> !root_stream_done);

  // The engine's lanes reach the Keccak unit only while it is the client, with share B zero
  a_engine_lane_share :
  assert property (@(posedge i_clk) disable iff (!check_rst_n)
      (kc_client == KC_PKA) |-> (kc_lane_b == '0));
`endif

endmodule
