// Public-key engine types and constants

package igp_pka_pkg;

  import igp_pkg::*;

  /* verilator lint_off UNUSEDPARAM */

  // Field elements: 256 bits in four work RAM rows, row 0 least significant
  localparam int unsigned ELEMENT_W = 6;
  localparam int unsigned ELEMENT_ROWS = 4;
  localparam int unsigned ROW_INDEX_W = 2;
  localparam int unsigned ELEMENT_BITS = P256_W;
  localparam int unsigned WIDE_W = 2 * P256_W;

  // Multiplier words and the add chain words
  localparam int unsigned WORD_W = 32;
  localparam int unsigned WORDS = P256_W / WORD_W;
  localparam int unsigned WORD_INDEX_W = $clog2(WORDS);
  localparam int unsigned CHAIN_W = WRAM_DATA_W;
  localparam int unsigned CHAINS = P256_W / CHAIN_W;
  localparam int unsigned CHAIN_INDEX_W = $clog2(CHAINS);
  // Montgomery accumulator: nine words, and one more bit beside it
  localparam int unsigned ACC_WORDS = WORDS + 1;
  localparam int unsigned ACC_W = ACC_WORDS * WORD_W;
  localparam int unsigned SCALE_W = 64;

  // Program counter, execute cycle counter and loop counter
  localparam int unsigned PC_W = 9;
  localparam int unsigned STEP_COUNT_W = 11;  // up to RED_CYCLES
  localparam int unsigned LOOP_W = 9;
  localparam int unsigned EXP_BITS = P256_W;
  localparam int unsigned LOAD_INDEX_W = 4;
  localparam int unsigned STORE_INDEX_W = 3;

  // Instructions of the program table
  typedef enum logic [3:0] {
    PO_END    = 4'd0,   // end of the program
    PO_MUL    = 4'd1,   // dst = src1 src2 R^-1 mod p or n
    PO_ADD    = 4'd2,   // dst = src1 + src2 mod p or n
    PO_SUB    = 4'd3,   // dst = src1 - src2 mod p or n
    PO_SEL    = 4'd4,   // dst = mask ? src2 : src1
    PO_RED    = 4'd5,   // dst = {src2, src1} mod (p - 1) or (n - 1)
    PO_MAD    = 4'd6,   // {dst + 1, dst} = aux[63:0] (n or n - 1) + {src2, src1}
    PO_CMP    = 4'd7,   // code aux = (src1 == src2)
    PO_TST    = 4'd8,   // code aux = (src1 != 0), or retry when src1 is zero
    PO_CONST  = 4'd9,   // dst = constant aux
    PO_SCALAR = 4'd10,  // scalar register = {src2, src1}
    PO_EXEC   = 4'd11,  // {dst + 1, dst} = executed scalar
    PO_OUT    = 4'd12,  // output register = {src1, src2}
    PO_OUTGET = 4'd13,  // {dst + 1, dst} = output register
    PO_CODE   = 4'd14,  // code aux = good
    PO_LOOP   = 4'd15   // loop of kind aux to the next loop end
  } pka_op_e;

  typedef struct packed {
    pka_op_e              op;
    logic                 modulus;    // 0: p, 1: n
    logic [ELEMENT_W-1:0] dst;
    logic [ELEMENT_W-1:0] src1;
    logic [ELEMENT_W-1:0] src2;
    logic [ELEMENT_W-1:0] aux;        // third source, constant, check or loop kind
    logic                 shift;      // take the next scalar bit into the mask
    logic                 record;     // shift the mask into the executed scalar
    logic                 loop_end;
    logic                 exp_bit;    // run only where the loop's exponent bit is one
    logic                 key_only;
    logic                 sign_only;
    logic                 merge;      // keep a bad code bad
    logic                 retry;      // zero test sets the retry flag
    logic                 less;       // MAD takes the modulus minus one
  } pka_instr_t;
  localparam int unsigned INSTR_W = 38;

  // Execute schedule. A Montgomery iteration issues eight products of a_j b_i, the word
  // factor, eight products of m n_j and two carry folds; a product leaves the multiplier
  // four cycles after it was issued. The add chain forms a + b (or a - b, 2r + bit) one
  // word a cycle and subtracts the modulus one cycle behind it, then selects.
  localparam int unsigned MUL_LATENCY = 4;
  localparam int unsigned MUL_SLOTS = 19;
  localparam int unsigned MUL_ISSUE = WORDS * MUL_SLOTS;
  localparam int unsigned MUL_MOVE = MUL_ISSUE + MUL_LATENCY;
  localparam int unsigned CHAIN_STEP = CHAINS + 2;
  localparam int unsigned MUL_CYCLES = MUL_MOVE + 1 + CHAIN_STEP;
  localparam int unsigned MAD_ISSUE = 2 * 2 * WORDS;
  localparam int unsigned MAD_CYCLES = MAD_ISSUE + MUL_LATENCY;
  localparam int unsigned RED_CYCLES = P256_W * CHAIN_STEP;

  // Rows loaded, execute cycles and rows stored of each operation
  function automatic logic [LOAD_INDEX_W-1:0] load_rows(pka_op_e op);
    case (op)
      PO_MUL, PO_ADD, PO_SUB, PO_SEL, PO_RED, PO_CMP, PO_SCALAR, PO_OUT: return 4'd8;
      PO_MAD: return 4'd9;
      PO_TST: return 4'd4;
      default: return 4'd0;
    endcase
  endfunction

  function automatic logic [STEP_COUNT_W-1:0] exec_cycles(pka_op_e op);
    case (op)
      PO_MUL: return STEP_COUNT_W'(MUL_CYCLES);
      PO_ADD, PO_SUB: return STEP_COUNT_W'(CHAIN_STEP);
      PO_RED: return STEP_COUNT_W'(RED_CYCLES);
      PO_MAD: return STEP_COUNT_W'(MAD_CYCLES);
      default: return STEP_COUNT_W'(1);
    endcase
  endfunction

  function automatic logic [STORE_INDEX_W:0] store_rows(pka_op_e op);
    case (op)
      PO_MUL, PO_ADD, PO_SUB, PO_SEL, PO_RED, PO_CONST: return 4'd4;
      PO_MAD, PO_EXEC, PO_OUTGET: return 4'd8;
      default: return 4'd0;
    endcase
  endfunction

  localparam logic MODULUS_P = 1'b0;
  localparam logic MODULUS_N = 1'b1;
  localparam logic [ELEMENT_W-1:0] LOOP_LADDER = 6'd0;
  localparam logic [ELEMENT_W-1:0] LOOP_EXP = 6'd1;

  // Elements written by PKA_DRAW and PKA_HASH; a 384-bit value is low then high
  localparam logic [ELEMENT_W-1:0] EL_M = 6'd0;
  localparam logic [ELEMENT_W-1:0] EL_L = 6'd1;
  localparam logic [ELEMENT_W-1:0] EL_RHO = 6'd2;
  localparam logic [ELEMENT_W-1:0] EL_NONCE = 6'd3;
  localparam logic [ELEMENT_W-1:0] EL_B1 = 6'd4;
  localparam logic [ELEMENT_W-1:0] EL_B2 = 6'd5;
  localparam logic [ELEMENT_W-1:0] EL_CD1 = 6'd6;
  localparam logic [ELEMENT_W-1:0] EL_CD1_HI = 6'd7;
  localparam logic [ELEMENT_W-1:0] EL_CD2 = 6'd8;
  localparam logic [ELEMENT_W-1:0] EL_CD2_HI = 6'd9;
  localparam logic [ELEMENT_W-1:0] EL_E = 6'd10;
  localparam logic [ELEMENT_W-1:0] EL_CK1 = 6'd11;
  localparam logic [ELEMENT_W-1:0] EL_CK1_HI = 6'd12;
  localparam logic [ELEMENT_W-1:0] EL_CK2 = 6'd13;
  localparam logic [ELEMENT_W-1:0] EL_CK2_HI = 6'd14;

  // Curve order and field prime
  localparam logic [P256_W-1:0] P256_P =
      256'hffffffff00000001000000000000000000000000ffffffffffffffffffffffff;
  localparam logic [P256_W-1:0] P256_N =
      256'hffffffff00000000ffffffffffffffffbce6faada7179e84f3b9cac2fc632551;
  // -modulus^-1 mod 2^32, the Montgomery word factor
  localparam logic [WORD_W-1:0] P256_P_FACTOR = 32'h00000001;
  localparam logic [WORD_W-1:0] P256_N_FACTOR = 32'hee00bc4f;
  // Fermat exponents
  localparam logic [P256_W-1:0] P256_P_EXP =
      256'hffffffff00000001000000000000000000000000fffffffffffffffffffffffd;
  localparam logic [P256_W-1:0] P256_N_EXP =
      256'hffffffff00000000ffffffffffffffffbce6faada7179e84f3b9cac2fc63254f;

  // Constants of PO_CONST, R = 2^256, Montgomery forms mod p unless named
  localparam int unsigned NUM_CONSTS = 9;
  localparam logic [NUM_CONSTS-1:0][P256_W-1:0] CONSTS = '{
      // b R mod p
      256'hdc30061d04874834e5a220abf7212ed6acf005cd78843090d89cdf6229c4bddf,
      // y_G R mod p
      256'h8571ff1825885d85d2e88688dd21f3258b4ab8e4ba19e45cddf25357ce95560a,
      // x_G R mod p
      256'h18905f76a53755c679fb732b7762251075ba95fc5fedb60179e730d418a9143c,
      // R^2 mod n
      256'h66e12d94f3d956202845b2392b6bec594699799c49bd6fa683244c95be79eea2,
      // R^2 mod p
      256'h00000004fffffffdfffffffffffffffefffffffbffffffff0000000000000003,
      // R mod n
      256'h00000000ffffffff00000000000000004319055258e8617b0c46353d039cdaaf,
      // R mod p
      256'h00000000fffffffeffffffffffffffffffffffff000000000000000000000001,
      // one
      256'h1,
      // zero
      256'h0
  };

  /* verilator lint_on UNUSEDPARAM */

endpackage
