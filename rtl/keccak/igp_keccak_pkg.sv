// Keccak constants and types

package igp_keccak_pkg;

  import igp_pkg::LANE_W;

  // Sizes
  localparam int unsigned STATE_LANES = 25;
  localparam int unsigned RATE_LANES = 17;
  localparam int unsigned ROUNDS = 24;
  localparam int unsigned ROUND_W = 5;
  localparam int unsigned LANE_INDEX_W = 5;
  localparam int unsigned KEY_LANES = 4;
  localparam int unsigned QUARTERS = 4;
  localparam int unsigned QUARTER_W = LANE_W / QUARTERS;

  // Round steps: the linear step, then chi over the quarters, pipelined by one cycle
  localparam int unsigned ROUND_STEPS = QUARTERS + 2;
  localparam int unsigned STEP_W = 3;
  localparam int unsigned STEP_LINEAR = 0;
  localparam int unsigned STEP_FIRST_FORM = 1;
  localparam int unsigned STEP_FIRST_WRITE = 2;
  localparam int unsigned PERM_CYCLES = ROUNDS * ROUND_STEPS;

  typedef logic [STATE_LANES-1:0][LANE_W-1:0] state_t;
  typedef logic [STATE_LANES-1:0][QUARTER_W-1:0] quarter_t;

  // Rho offsets, index x + 5y
  localparam int unsigned RHO_OFFSET[STATE_LANES] = '{
      0,
      1,
      62,
      28,
      27,
      36,
      44,
      6,
      55,
      20,
      3,
      10,
      43,
      25,
      39,
      41,
      45,
      15,
      21,
      8,
      18,
      2,
      61,
      56,
      14
  };

  // Iota constants
  localparam logic [LANE_W-1:0] ROUND_CONSTANT[ROUNDS] = '{
      64'h0000_0000_0000_0001,
      64'h0000_0000_0000_8082,
      64'h8000_0000_0000_808a,
      64'h8000_0000_8000_8000,
      64'h0000_0000_0000_808b,
      64'h0000_0000_8000_0001,
      64'h8000_0000_8000_8081,
      64'h8000_0000_0000_8009,
      64'h0000_0000_0000_008a,
      64'h0000_0000_0000_0088,
      64'h0000_0000_8000_8009,
      64'h0000_0000_8000_000a,
      64'h0000_0000_8000_808b,
      64'h8000_0000_0000_008b,
      64'h8000_0000_0000_8089,
      64'h8000_0000_0000_8003,
      64'h8000_0000_0000_8002,
      64'h8000_0000_0000_0080,
      64'h0000_0000_0000_800a,
      64'h8000_0000_8000_000a,
      64'h8000_0000_8000_8081,
      64'h8000_0000_0000_8080,
      64'h0000_0000_8000_0001,
      64'h8000_0000_8000_8008
  };

  // Padding and HMAC lanes
  localparam logic [LANE_W-1:0] SHA3_PAD = 64'h06;
  localparam logic [LANE_W-1:0] SHAKE_PAD = 64'h1f;
  localparam logic [LANE_W-1:0] PAD_END = {8'h80, 56'h0};
  localparam logic [LANE_W-1:0] IPAD_LANE = {8{8'h36}};
  localparam logic [LANE_W-1:0] OPAD_LANE = {8{8'h5c}};

  // Control states, one flop each
  typedef enum int unsigned {
    KS_IDLE    = 0,
    KS_CLIENT  = 1,
    KS_LABEL   = 2,
    KS_KEY     = 3,
    KS_MESSAGE = 4,
    KS_PAD     = 5,
    KS_SQUEEZE = 6
  } keccak_state_e;
  localparam int unsigned NUM_KS = 7;

endpackage
