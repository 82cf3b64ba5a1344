// Igil-PUF shared types

package igp_pkg;

  // Some sizes are here for the testbench and the documents, not for every build
  /* verilator lint_off UNUSEDPARAM */

  // Response and code sizes
  localparam int unsigned PUF_WORDS = 94;
  localparam int unsigned PUF_WORD_W = 32;
  localparam int unsigned PUF_ADDR_W = 8;
  localparam int unsigned RESPONSE_BITS = PUF_WORDS * PUF_WORD_W;
  localparam int unsigned READOUTS = 16;
  localparam int unsigned COUNT_W = 5;

  // Ring-oscillator array: one group per PUF word, one pair per bit
  localparam int unsigned RO_GROUPS = PUF_WORDS;
  localparam int unsigned RO_PAIRS = PUF_WORD_W;
  localparam int unsigned RO_GROUP_W = 8;
  localparam int unsigned RO_PAIR_W = 5;
  localparam int unsigned RO_COUNT_W = 16;
  localparam int unsigned RO_DATA_W = 2 * RO_COUNT_W;
  localparam int unsigned RO_STOP = 8;
  localparam int unsigned RO_MEASURES = 16;
  localparam int unsigned RO_SUM_W = 21;
  localparam int unsigned RO_GATE_W = 4;
  localparam int unsigned RO_GATE_MIN = 10;
  localparam int unsigned RO_GATE_MAX = 12;
  localparam int unsigned RO_FRAC_W = 16;
  localparam int unsigned RO_THRESH_W = 16;
  localparam int unsigned RO_WINDOW_W = 20;
  localparam int unsigned RO_CLASS0_W = 13;

  // Generalized concatenated code, RS(47,39) over GF(2^6) on RM(1,6) blocks
  localparam int unsigned GC_LEVELS = 2;
  localparam int unsigned GF_M = 6;
  localparam int unsigned RS_N = 47;
  localparam int unsigned RS_K = 39;
  localparam int unsigned RS_T = 4;
  localparam int unsigned RS_NSYM = 2 * RS_T;
  localparam int unsigned GF_POLY = 'h43;
  localparam int unsigned GMD_TRIALS = 5;
  localparam int unsigned GMD_ERASE_STEP = 2;
  localparam int unsigned SYM_INDEX_W = 6;
  // Feed index, 47 x pass + block
  localparam int unsigned FEED_INDEX_W = 7;

  localparam int unsigned RM_M = 6;
  localparam int unsigned RM_N = 64;
  localparam int unsigned CLASS_W = 2;
  localparam int unsigned FHT_VALUE_W = 10;
  localparam int unsigned MARGIN_W = 9;
  localparam int unsigned RM_CYCLES = 24;
  localparam int unsigned RM_LEVEL2_CYCLES = 4;

  // Decoder pair: copy B runs this many cycles behind copy A
  localparam int unsigned PAIR_DELAY = 2;

  // Timed window, last record beat to posted result
  localparam int unsigned WINDOW_CYCLES = 3468;

  // Class weights, index = class
  localparam logic [3:0] CLASS_WEIGHT[4] = '{4'd0, 4'd1, 4'd3, 4'd7};

  // Keys and hashing
  localparam int unsigned KEY_W = 256;
  localparam int unsigned LANE_W = 64;
  localparam int unsigned TAG_W = 224;
  localparam int unsigned LABEL_W = 256;
  localparam int unsigned NUM_SLOTS = 8;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned NUM_PORTS = 4;
  localparam int unsigned POLICY_W = 4;

  // "Igil-PUF root key" followed by zero bytes, byte 0 in bits 7:0
  localparam logic [LABEL_W-1:0] ROOT_LABEL = {
    120'h0, 8'h79, 8'h65, 8'h6b, 8'h20, 8'h74, 8'h6f, 8'h6f, 8'h72, 8'h20, 8'h46,
    8'h55, 8'h50, 8'h2d, 8'h6c, 8'h69, 8'h67, 8'h49
  };

  // Work RAM
  localparam int unsigned WRAM_ROWS = 256;
  localparam int unsigned WRAM_ADDR_W = 8;
  localparam int unsigned WRAM_DATA_W = 64;

  // Helper record, in 64-bit rows
  localparam int unsigned REC_ROWS = 148;
  localparam int unsigned REC_WORDS = 296;
  localparam int unsigned REC_SYM_ROW0 = 4;
  localparam int unsigned REC_ROWS_PER_SYM = 3;
  localparam int unsigned REC_PAD_ROW0 = REC_SYM_ROW0 + RS_N * REC_ROWS_PER_SYM;
  localparam int unsigned REC_PAD_ROWS = REC_ROWS - REC_PAD_ROW0;
  localparam logic [7:0] REC_VERSION = 8'h01;
  localparam logic [3:0] REC_CODE = 4'h2;
  localparam logic [3:0] REC_SOURCE_SRAM = 4'h0;
  localparam logic [3:0] REC_SOURCE_RO = 4'h1;
  localparam logic [7:0] REC_CODE_ID = {REC_SOURCE_SRAM, REC_CODE};
  localparam logic [31:0] REC_HEADER = {16'(REC_WORDS), REC_CODE_ID, REC_VERSION};
  localparam logic [31:0] REC_HEADER_RO = {16'(REC_WORDS), REC_SOURCE_RO, REC_CODE, REC_VERSION};

  // Response shares during reconstruct, two PUF words per row
  localparam int unsigned SHARE_A_ROW0 = 148;
  localparam int unsigned SHARE_B_ROW0 = 195;
  localparam int unsigned SHARE_ROWS = 47;

  // One-count planes during enroll, block b in rows 21 + 5b to 25 + 5b
  localparam int unsigned COUNT_ROW0 = 21;
  localparam int unsigned COUNT_ROWS_PER_SYM = 5;

  // Rows wiped once the KDF has the response: the shares, or the counts above the record
  localparam int unsigned SECRET_ROW0 = REC_ROWS;
  localparam int unsigned RECON_SECRET_LAST = SHARE_B_ROW0 + SHARE_ROWS - 1;
  localparam int unsigned ENROLL_SECRET_LAST = WRAM_ROWS - 1;

  // Entropy draws
  localparam int unsigned MSG_WORDS = 9;
  localparam int unsigned SEED_WORDS = 2;

  // Keystream generator: Trivium instances, each giving KS_STEP_BITS bits per step.
  // A step gives the chi bits in its low CHI_RAND_W bits and the lane refresh word above.
  localparam int unsigned KS_INSTANCES = 8;
  localparam int unsigned KS_STATE_W = 288;
  localparam int unsigned KS_STEP_BITS = 64;
  localparam int unsigned KS_OUT_W = KS_INSTANCES * KS_STEP_BITS;
  localparam int unsigned KS_KEY_W = 80;
  localparam int unsigned KS_IV_W = 80;
  localparam int unsigned KS_INSTANCE_W = 3;
  localparam int unsigned KS_SEED_WORDS = 6;
  localparam int unsigned KS_WARMUP_STEPS = 1152;
  localparam int unsigned KS_WARMUP_CYCLES = KS_WARMUP_STEPS / KS_STEP_BITS;
  localparam int unsigned CHI_RAND_W = 400;
  localparam int unsigned REFRESH_W = LANE_W;
  // Bits of a step that are used, chi bits and refresh word, which the keystream check tests
  localparam int unsigned KS_USED_W = CHI_RAND_W + REFRESH_W;

  // Command opcodes
  typedef enum logic [3:0] {
    OP_NONE        = 4'd0,
    OP_ENROLL      = 4'd1,
    OP_RECONSTRUCT = 4'd2,
    OP_DERIVE      = 4'd3,
    OP_LOCK        = 4'd4,
    OP_ATTEST_KEY  = 4'd5,
    OP_ATTEST_SIGN = 4'd6,
    OP_MEASURE     = 4'd7
  } opcode_e;

  localparam logic [3:0] PARENT_ROOT = 4'd8;

  // Result status codes
  typedef enum logic [7:0] {
    ST_OK           = 8'h00,
    ST_ERR_POWER    = 8'h01,
    ST_ERR_HEALTH   = 8'h02,
    ST_ERR_BUS      = 8'h03,
    ST_ERR_HEADER   = 8'h04,
    ST_ERR_DECODE   = 8'h05,
    ST_ERR_TAG      = 8'h06,
    ST_ERR_NO_ROOT  = 8'h07,
    ST_ERR_SLOT_LOCKED = 8'h08,
    ST_ERR_PARENT   = 8'h09,
    ST_ERR_LOCKED   = 8'h0a,
    ST_ERR_FAULT    = 8'h0b,
    ST_ERR_RETRY    = 8'h0c
  } status_e;

  // Slot policy
  typedef struct packed {
    logic       lock;
    logic       exportable;
    logic [1:0] port;
  } policy_t;

  // Queued command
  typedef struct packed {
    logic [LABEL_W-1:0] label;
    logic [3:0]         policy;
    logic [3:0]         parent;
    logic [SLOT_W-1:0]  slot;
    opcode_e            opcode;
  } command_t;

  // Posted result
  typedef struct packed {
    opcode_e opcode;
    status_e status;
  } result_t;

  // Register offsets
  localparam logic [11:0] REG_ID           = 12'h000;
  localparam logic [11:0] REG_STATUS       = 12'h004;
  localparam logic [11:0] REG_INTR_STATE   = 12'h008;
  localparam logic [11:0] REG_INTR_ENABLE  = 12'h00c;
  localparam logic [11:0] REG_INTR_TEST    = 12'h010;
  localparam logic [11:0] REG_CMD          = 12'h014;
  localparam logic [11:0] REG_RESULT       = 12'h018;
  localparam logic [11:0] REG_ZEROIZE      = 12'h01c;
  localparam logic [11:0] REG_DISCARDED    = 12'h020;
  localparam logic [11:0] REG_NVM_BASE     = 12'h024;
  localparam logic [11:0] REG_BUS_RETRY    = 12'h028;
  localparam logic [11:0] REG_PWR_TIMEOUT  = 12'h02c;
  localparam logic [11:0] REG_PWR_SETTLE   = 12'h030;
  localparam logic [11:0] REG_PWR_OFF      = 12'h034;
  localparam logic [11:0] REG_HEALTH_HW    = 12'h038;
  localparam logic [11:0] REG_HEALTH_STUCK = 12'h03c;
  localparam logic [11:0] REG_ALERT_CAUSE  = 12'h040;
  localparam logic [11:0] REG_ALERT_CLEAR  = 12'h044;
  localparam logic [11:0] REG_VAULT_STATUS = 12'h048;
  localparam logic [11:0] REG_SLOT_POLICY  = 12'h04c;
  localparam logic [11:0] REG_AGE_CTRL     = 12'h050;
  localparam logic [11:0] REG_LABEL0       = 12'h060;
  localparam logic [11:0] REG_RO_CTRL      = 12'h080;
  localparam logic [11:0] REG_RO_THRESH_LO = 12'h084;
  localparam logic [11:0] REG_RO_THRESH_HI = 12'h088;
  localparam logic [11:0] REG_RO_WINDOW_MIN = 12'h08c;
  localparam logic [11:0] REG_RO_WINDOW_MAX = 12'h090;
  localparam logic [11:0] REG_MEASURE0     = 12'h0a0;
  localparam logic [11:0] REG_ATTEST_OUT0  = 12'h0c0;

  localparam logic [31:0] ID_VALUE = 32'h4947_5001;

  // Register reset values
  localparam logic [3:0]  BUS_RETRY_RESET = 4'd3;
  localparam logic [15:0] PWR_TIMEOUT_RESET = 16'd1000;
  localparam logic [15:0] PWR_SETTLE_RESET = 16'd64;
  localparam logic [15:0] PWR_OFF_RESET = 16'd256;
  localparam logic [12:0] HEALTH_HW_MIN_RESET = 13'd1284;
  localparam logic [12:0] HEALTH_HW_MAX_RESET = 13'd1724;
  localparam logic [7:0]  HEALTH_STUCK_RESET = 8'd1;
  localparam logic        AGE_ENABLE_RESET = 1'b1;
  localparam logic [15:0] AGE_DWELL_RESET = 16'd0;
  localparam logic        RO_SOURCE_RESET = 1'b0;
  localparam logic [RO_GATE_W-1:0] RO_GATE_RESET = 4'd12;
  localparam logic [RO_CLASS0_W-1:0] RO_CLASS0_MAX_RESET = 13'd300;
  localparam logic [RO_THRESH_W-1:0] RO_T1_RESET = 16'd123;
  localparam logic [RO_THRESH_W-1:0] RO_T2_RESET = 16'd301;
  localparam logic [RO_THRESH_W-1:0] RO_T3_RESET = 16'd684;
  localparam logic [RO_WINDOW_W-1:0] RO_WINDOW_MIN_RESET = 20'h10000;
  localparam logic [RO_WINDOW_W-1:0] RO_WINDOW_MAX_RESET = 20'h80000;

  // Interrupt bits
  localparam int unsigned INTR_RESULT = 0;
  localparam int unsigned INTR_ZEROIZE_DONE = 1;
  localparam int unsigned INTR_ALERT = 2;
  localparam int unsigned NUM_INTR = 3;

  // Recoverable and fatal alert causes
  localparam int unsigned RECOV_POWER = 0;
  localparam int unsigned RECOV_HEALTH = 1;
  localparam int unsigned RECOV_BUS = 2;
  localparam int unsigned RECOV_SIDELOAD = 3;
  localparam int unsigned NUM_RECOV = 4;
  localparam int unsigned FATAL_FSM = 0;
  localparam int unsigned FATAL_MISMATCH = 1;
  localparam int unsigned FATAL_FAULT = 2;
  localparam int unsigned FATAL_LOCKSTEP = 3;
  localparam int unsigned FATAL_KEYSTREAM = 4;
  localparam int unsigned NUM_FATAL = 5;

  // Configuration registers as seen by the units
  typedef struct packed {
    logic [31:6] nvm_base;
    logic [3:0]  bus_retry;
    logic [15:0] pwr_timeout;
    logic [15:0] pwr_settle;
    logic [15:0] pwr_off;
    logic [12:0] health_hw_min;
    logic [12:0] health_hw_max;
    logic [7:0]  health_stuck;
    logic        age_enable;
    logic [15:0] age_dwell;
    logic                    ro_source;
    logic [RO_GATE_W-1:0]    ro_gate;
    logic [RO_CLASS0_W-1:0]  ro_class0_max;
    logic [RO_THRESH_W-1:0]  ro_t1;
    logic [RO_THRESH_W-1:0]  ro_t2;
    logic [RO_THRESH_W-1:0]  ro_t3;
    logic [RO_WINDOW_W-1:0]  ro_window_min;
    logic [RO_WINDOW_W-1:0]  ro_window_max;
  } config_t;

  // Unit status returned with done. Any two codes differ in at least two bits and OK
  // is neither all zeros nor all ones, so one upset never turns a code into another.
  typedef enum logic [3:0] {
    UNIT_OK     = 4'b0101,
    UNIT_POWER  = 4'b0011,
    UNIT_HEALTH = 4'b0110,
    UNIT_BUS    = 4'b1001,
    UNIT_HEADER = 4'b1010,
    UNIT_RETRY  = 4'b1100,
    UNIT_CHECK  = 4'b1111
  } unit_status_e;

  // Decision codes of the timed window and the lockstep flag, two complementary bits.
  // One upset of either value gives 2'b00 or 2'b11, which is neither.
  typedef enum logic [1:0] {
    CODE_GOOD = 2'b01,
    CODE_BAD  = 2'b10
  } code_e;

  // Clock-gated units
  typedef enum int unsigned {
    CG_REGS    = 0,
    CG_PUF     = 1,
    CG_ENROLL  = 2,
    CG_ENCODER = 3,
    CG_HELPER  = 4,
    CG_RM      = 5,
    CG_GMD     = 6,
    CG_KECCAK  = 7,
    CG_VAULT   = 8,
    CG_WRAM    = 9,
    CG_ENTROPY = 10,
    CG_PKA     = 11
  } cg_unit_e;
  localparam int unsigned NUM_CG = 12;

  // Work RAM clients, lowest index wins
  localparam int unsigned WC_PUF = 0;
  localparam int unsigned WC_ENROLL = 1;
  localparam int unsigned WC_ENCODER = 2;
  localparam int unsigned WC_HELPER = 3;
  localparam int unsigned WC_PKA = 4;
  localparam int unsigned NUM_WRAM_CLIENTS = 5;

  // Entropy clients, lowest index wins
  localparam int unsigned EC_ENCODER = 0;
  localparam int unsigned EC_ENROLL = 1;
  localparam int unsigned EC_RO = 2;
  localparam int unsigned EC_KEYSTREAM = 3;
  localparam int unsigned EC_PKA = 4;
  localparam int unsigned NUM_ENT_CLIENTS = 5;

  // One-hot check sources
  typedef enum int unsigned {
    FS_REGS    = 0,
    FS_PUF     = 1,
    FS_ENROLL  = 2,
    FS_ENCODER = 3,
    FS_HELPER  = 4,
    FS_RM      = 5,
    FS_GMD     = 6,
    FS_KECCAK  = 7,
    FS_VAULT   = 8,
    FS_ENTROPY = 9,
    FS_WRAM    = 10,
    FS_ALERT   = 11,
    FS_KEYSTREAM = 12,
    FS_PKA     = 13
  } fsm_source_e;
  localparam int unsigned NUM_FSM_SRC = 14;

  // Duplicated FSMs
  localparam int unsigned DUP_DISPATCH = 0;
  localparam int unsigned DUP_VAULT = 1;
  localparam int unsigned NUM_DUP = 2;

  // Keccak modes
  typedef enum logic [2:0] {
    KM_DIGEST = 3'd0,  // SHA3-256 of the lane stream into the message register
    KM_KDF    = 3'd1,  // SHAKE256 of the lane stream and the root label, 512 bits out
    KM_HMAC   = 3'd2,  // HMAC-SHA3-256 of the message register under the key register
    KM_DERIVE = 3'd3,  // SHAKE256 of the lane stream, 256 bits out
    KM_HASH   = 3'd4,  // SHA3-256 of the lane stream, 4 lanes out on the output port
    KM_XOF    = 3'd5   // SHAKE256 of the lane stream, 6 lanes out on the output port
  } keccak_mode_e;

  // Keccak lane clients
  typedef enum logic [2:0] {
    KC_ENROLL  = 3'd0,
    KC_ENCODER = 3'd1,
    KC_HELPER  = 3'd2,
    KC_VAULT   = 3'd3,
    KC_PKA     = 3'd4
  } keccak_client_e;

  // Vault key destination for the Keccak key bus
  typedef enum logic [1:0] {
    KD_NONE = 2'd0,
    KD_ROOT = 2'd1,
    KD_SLOT = 2'd2
  } key_dest_e;

  // Encoder operations
  typedef enum logic [1:0] {
    ENC_DRAW    = 2'd0,  // draw 9 words and encode both levels
    ENC_FEED    = 2'd1,  // feed the masked blocks to the decoder pair, once per level
    ENC_REBUILD = 2'd2   // stream the response shares to the Keccak unit
  } encoder_op_e;

  // Helper-data manager operations
  typedef enum logic [2:0] {
    HLP_HEADER    = 3'd0,  // write header and zero tag into rows 0 to 3
    HLP_FETCH     = 3'd1,  // read the record from NVM, check the header
    HLP_DIGEST    = 3'd2,  // stream the record to the Keccak unit
    HLP_TAG_WRITE = 3'd3,  // write the Keccak tag into rows 0 to 3
    HLP_TAG_CHECK = 3'd4,  // compare the Keccak tag with rows 0 to 3
    HLP_STORE     = 3'd5   // write the record to NVM
  } helper_op_e;

  // Attestation key pair on NIST P-256
  localparam int unsigned P256_W = 256;
  localparam int unsigned OUT_W = 2 * P256_W;
  localparam int unsigned MEASURE_W = 256;
  localparam int unsigned HASH_LANES = 4;
  localparam int unsigned XOF_LANES = 6;
  localparam int unsigned LADDER_BITS = 320;
  localparam int unsigned ATTEST_KEY_WORDS = 12;
  localparam int unsigned ATTEST_SIGN_WORDS = 36;

  // "Igil-PUF attest key" and "Igil-PUF attest nonce", zero-padded, byte 0 in bits 7:0
  localparam logic [LABEL_W-1:0] ATTEST_KEY_LABEL = {
    104'h0, 8'h79, 8'h65, 8'h6b, 8'h20, 8'h74, 8'h73, 8'h65, 8'h74, 8'h74, 8'h61, 8'h20,
    8'h46, 8'h55, 8'h50, 8'h2d, 8'h6c, 8'h69, 8'h67, 8'h49
  };
  localparam logic [LABEL_W-1:0] ATTEST_NONCE_LABEL = {
    88'h0, 8'h65, 8'h63, 8'h6e, 8'h6f, 8'h6e, 8'h20, 8'h74, 8'h73, 8'h65, 8'h74, 8'h74,
    8'h61, 8'h20, 8'h46, 8'h55, 8'h50, 8'h2d, 8'h6c, 8'h69, 8'h67, 8'h49
  };

  // Public-key engine operations and Keccak transfers
  typedef enum logic [1:0] {
    PKA_DRAW = 2'd0,  // draw the engine's entropy words
    PKA_HASH = 2'd1,  // source the tail lanes of one Keccak operation and take its output
    PKA_RUN  = 2'd2   // run the program of the command
  } pka_step_e;

  typedef enum logic [2:0] {
    PH_D1      = 3'd0,  // tail: attest key label; output c_d, first copy
    PH_D2      = 3'd1,  // tail: attest key label; output c_d, second copy
    PH_E       = 3'd2,  // lanes: M || D; output e
    PH_K1      = 3'd3,  // tail: nonce label || e || nonce entropy; output c_k, first copy
    PH_K2      = 3'd4,  // tail: nonce label || e || nonce entropy; output c_k, second copy
    PH_MEASURE = 3'd5   // lanes: M || label; output the next M
  } pka_hash_e;

  // Engine checks, each a two-bit code
  typedef enum int unsigned {
    CK_D      = 0,  // both copies of d equal
    CK_K      = 1,  // both copies of k equal
    CK_SCALAR = 2,  // executed scalar equals the second copy plus m n
    CK_BASE   = 3,  // base point on the curve
    CK_CURVE  = 4,  // ladder result on the curve
    CK_Z      = 5,  // ladder result Z not zero
    CK_LADDER = 6,  // R1 equals R0 + G
    CK_S      = 7,  // both computations of s equal
    CK_OUT    = 8   // output register checked from its own contents
  } pka_check_e;
  localparam int unsigned NUM_PKA_CHECKS = 9;

  /* verilator lint_on UNUSEDPARAM */

endpackage
