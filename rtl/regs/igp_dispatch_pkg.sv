// Command dispatcher states and step bookkeeping, shared by its two halves

package igp_dispatch_pkg;

  // State bits
  localparam int unsigned S_IDLE = 0;
  localparam int unsigned S_E_DRAW = 1;
  localparam int unsigned S_E_SEED = 2;
  localparam int unsigned S_E_KSEED = 3;
  localparam int unsigned S_E_READ = 4;
  localparam int unsigned S_E_KDF = 5;
  localparam int unsigned S_E_HEADER = 6;
  localparam int unsigned S_E_DIGEST = 7;
  localparam int unsigned S_E_HMAC = 8;
  localparam int unsigned S_E_TAG = 9;
  localparam int unsigned S_E_STORE = 10;
  localparam int unsigned S_R_DRAW = 11;
  localparam int unsigned S_R_SEED = 12;
  localparam int unsigned S_R_KSEED = 13;
  localparam int unsigned S_R_READ = 14;
  localparam int unsigned S_R_FETCH = 15;
  localparam int unsigned S_R_PASS1 = 16;
  localparam int unsigned S_R_GMD1 = 17;
  localparam int unsigned S_R_PASS2 = 18;
  localparam int unsigned S_R_GMD2 = 19;
  localparam int unsigned S_R_KDF = 20;
  localparam int unsigned S_R_HMAC = 21;
  localparam int unsigned S_R_CHECK = 22;
  localparam int unsigned S_D_CHECK = 23;
  localparam int unsigned S_D_KSEED = 24;
  localparam int unsigned S_D_RUN = 25;
  localparam int unsigned S_A_KSEED = 26;
  localparam int unsigned S_A_DRAW = 27;
  localparam int unsigned S_A_D1_ROOT = 28;
  localparam int unsigned S_A_D1_TAIL = 29;
  localparam int unsigned S_A_D2_ROOT = 30;
  localparam int unsigned S_A_D2_TAIL = 31;
  localparam int unsigned S_A_E = 32;
  localparam int unsigned S_A_K1_ROOT = 33;
  localparam int unsigned S_A_K1_TAIL = 34;
  localparam int unsigned S_A_K2_ROOT = 35;
  localparam int unsigned S_A_K2_TAIL = 36;
  localparam int unsigned S_A_MEASURE = 37;
  localparam int unsigned S_A_RUN = 38;
  localparam int unsigned S_A_WIPE = 39;
  localparam int unsigned S_POST = 40;
  localparam int unsigned S_CLEAN = 41;
  localparam int unsigned S_Z_CLEAR = 42;
  localparam int unsigned S_Z_DRAIN = 43;
  localparam int unsigned NUM_STATES = 44;

  typedef logic [NUM_STATES-1:0] state_t;
  localparam state_t STATE_RESET = state_t'(1) << S_IDLE;

  // The step states, enroll, reconstruct and derive, which the sequencer runs
  localparam state_t STEP_STATES = ((state_t'(1) << (S_D_RUN + 1)) - state_t'(1)) &
      ~(state_t'(1) << S_IDLE);

  // The steps of MEASURE, ATTEST_KEY and ATTEST_SIGN, which igp_dispatch_attest runs
  localparam state_t ATTEST_STATES = ((state_t'(1) << (S_A_WIPE + 1)) - state_t'(1)) &
      ~((state_t'(1) << S_A_KSEED) - state_t'(1));

  // Done pulses latched per step
  localparam int unsigned D_PUF = 0;
  localparam int unsigned D_ENROLL = 1;
  localparam int unsigned D_ENC = 2;
  localparam int unsigned D_HLP = 3;
  localparam int unsigned D_GMD = 4;
  localparam int unsigned D_KC = 5;
  localparam int unsigned D_SEED = 6;
  localparam int unsigned D_DERIVE = 7;
  localparam int unsigned D_KSEED = 8;
  localparam int unsigned D_PASS = 9;
  localparam int unsigned D_LEVEL = 10;
  localparam int unsigned D_PKA = 11;
  localparam int unsigned D_ROOT = 12;
  localparam int unsigned D_WIPE = 13;
  localparam int unsigned NUM_DONE = 14;

  typedef logic [NUM_DONE-1:0] done_t;

  function automatic done_t done_bit(input int unsigned index);
    return done_t'(1) << index;
  endfunction

  function automatic logic step_done(input done_t seen, input done_t need);
    return (seen & need) == need;
  endfunction

  // Stages of the reconstruct window, each ending at its own count
  localparam int unsigned STAGE_PASS1 = 0;
  localparam int unsigned STAGE_GMD1 = 1;
  localparam int unsigned STAGE_PASS2 = 2;
  localparam int unsigned STAGE_GMD2 = 3;
  localparam int unsigned STAGE_KDF = 4;
  localparam int unsigned STAGE_HMAC = 5;
  localparam int unsigned STAGE_CHECK = 6;
  localparam int unsigned WINDOW_STAGES = 7;

  // What ends a step: the dones it waits for, or a failure that posts at once. The tag
  // check waits for the end count alone, so no done ends it.
  typedef struct packed {
    done_t need;
    logic  attest;
    logic  ends_on_done;
    logic  puf_fail_posts;
    logic  hlp_fail_posts;
    logic  check_posts;
  } step_t;

  function automatic step_t step_row(input int unsigned state);
    step_t step;
    step = '0;
    step.ends_on_done = 1'b1;
    case (state)
      S_E_DRAW, S_R_DRAW: step.need = done_bit(D_ENC);
      S_E_SEED, S_R_SEED: step.need = done_bit(D_SEED);
      S_E_KSEED, S_R_KSEED, S_D_KSEED: step.need = done_bit(D_KSEED);
      S_E_READ: begin
        step.need = done_bit(D_PUF) | done_bit(D_ENROLL);
        step.puf_fail_posts = 1'b1;
      end
      S_E_KDF: step.need = done_bit(D_KC) | done_bit(D_ENROLL);
      S_E_HEADER, S_E_TAG, S_E_STORE, S_R_FETCH: begin
        step.need = done_bit(D_HLP);
        step.hlp_fail_posts = 1'b1;
      end
      S_E_DIGEST: begin
        step.need = done_bit(D_HLP) | done_bit(D_KC);
        step.hlp_fail_posts = 1'b1;
      end
      S_E_HMAC, S_R_HMAC: step.need = done_bit(D_KC);
      S_R_READ: begin
        step.need = done_bit(D_PUF);
        step.puf_fail_posts = 1'b1;
      end
      S_R_PASS1: step.need = done_bit(D_PASS);
      S_R_GMD1: step.need = done_bit(D_LEVEL) | done_bit(D_HLP) | done_bit(D_KC);
      S_R_PASS2: step.need = done_bit(D_ENC);
      S_R_GMD2: step.need = done_bit(D_GMD);
      S_R_KDF: step.need = done_bit(D_KC) | done_bit(D_ENC);
      S_D_CHECK: step.check_posts = 1'b1;
      S_D_RUN: step.need = done_bit(D_KC) | done_bit(D_DERIVE);
      S_A_KSEED: begin
        step.need   = done_bit(D_KSEED);
        step.attest = 1'b1;
      end
      S_A_DRAW, S_A_RUN: begin
        step.need   = done_bit(D_PKA);
        step.attest = 1'b1;
      end
      S_A_D1_ROOT, S_A_D2_ROOT, S_A_K1_ROOT, S_A_K2_ROOT: begin
        step.need   = done_bit(D_ROOT);
        step.attest = 1'b1;
      end
      S_A_D1_TAIL, S_A_D2_TAIL, S_A_E, S_A_K1_TAIL, S_A_K2_TAIL, S_A_MEASURE: begin
        step.need   = done_bit(D_KC) | done_bit(D_PKA);
        step.attest = 1'b1;
      end
      S_A_WIPE: begin
        step.need   = done_bit(D_WIPE);
        step.attest = 1'b1;
      end
      default: step.ends_on_done = 1'b0;
    endcase
    return step;
  endfunction

  // Decode a one-hot state as the OR of its rows, which needs no priority between bits
  function automatic step_t step_decode(input state_t state);
    step_t step;
    step = '0;
    for (int unsigned index = 0; index < NUM_STATES; index++) begin
      if (state[index]) begin
        step = step | step_row(index);
      end
    end
    return step;
  endfunction

endpackage
