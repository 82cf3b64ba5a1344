// RS(44,32) encoder and codeword register

module igp_rs_enc
  import igp_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_clear,
    input  logic                            i_init,
    input  logic                            i_word_valid,
    input  logic [PUF_WORD_W-1:0]           i_word,
    output logic [      RS_N-1:0][GF_M-1:0] o_codeword
);

  localparam int unsigned SYMS_PER_WORD = PUF_WORD_W / GF_M;

  typedef logic [RS_NSYM:0][GF_M-1:0] generator_t;

  // Multiply two field elements at elaboration time
  function automatic logic [GF_M-1:0] gf_mul_const(logic [GF_M-1:0] a, logic [GF_M-1:0] b);
    logic [GF_M-1:0] product;
    logic [GF_M-1:0] shifted;
    product = '0;
    shifted = a;
    for (int unsigned i = 0; i < GF_M; i++) begin
      if (b[i]) begin
        product = product ^ shifted;
      end
      shifted = shifted[GF_M-1] ? ((shifted << 1) ^ GF_M'(GF_POLY)) : (shifted << 1);
    end
    return product;
  endfunction

  // Expand (x + alpha^1) ... (x + alpha^12), entry i is the coefficient of x^i
  function automatic generator_t rs_generator();
    generator_t g;
    logic [GF_M-1:0] root;
    g = '0;
    g[0] = GF_M'(1);
    root = GF_M'(1);
    for (int unsigned k = 1; k <= RS_NSYM; k++) begin
      root = gf_mul_const(root, GF_M'(2));
      for (int unsigned i = RS_NSYM; i > 0; i--) begin
        g[i] = g[i-1] ^ gf_mul_const(g[i], root);
      end
      g[0] = gf_mul_const(g[0], root);
    end
    return g;
  endfunction

  localparam generator_t GENERATOR = rs_generator();

  logic [RS_N-1:0][GF_M-1:0] codeword_r;
  logic [RS_N-1:0][GF_M-1:0] codeword_nxt;

  localparam int unsigned PARITY_W = RS_NSYM * GF_M;
  localparam int unsigned STEP_IN_W = PUF_WORD_W + PARITY_W;

  typedef logic [PARITY_W-1:0][STEP_IN_W-1:0] step_matrix_t;

  // Divide by g(x) for one word, byte 0 first, as a matrix over GF(2). Row i marks the
  // bits of {word, parity} that parity bit i of the result sums. Four chained symbol
  // steps were too deep for the slow corner.
  function automatic step_matrix_t rs_step_matrix();
    step_matrix_t matrix;
    logic [RS_NSYM-1:0][GF_M-1:0] parity;
    logic [PUF_WORD_W-1:0] word;
    logic [GF_M-1:0] feedback;
    for (int unsigned column = 0; column < STEP_IN_W; column++) begin
      parity = '0;
      word   = '0;
      if (column < PARITY_W) begin
        parity[column/GF_M][column%GF_M] = 1'b1;
      end else begin
        word[column-PARITY_W] = 1'b1;
      end
      for (int unsigned s = 0; s < SYMS_PER_WORD; s++) begin
        feedback = word[GF_M*s+:GF_M] ^ parity[0];
        for (int unsigned t = 0; t < RS_NSYM - 1; t++) begin
          parity[t] = parity[t+1] ^ gf_mul_const(GENERATOR[RS_NSYM-1-t], feedback);
        end
        parity[RS_NSYM-1] = gf_mul_const(GENERATOR[0], feedback);
      end
      for (int unsigned row = 0; row < PARITY_W; row++) begin
        matrix[row][column] = parity[row/GF_M][row%GF_M];
      end
    end
    return matrix;
  endfunction

  localparam step_matrix_t STEP_MATRIX = rs_step_matrix();

  logic [STEP_IN_W-1:0] step_in;
  logic [RS_NSYM-1:0][GF_M-1:0] parity_word;

  assign step_in = {i_word, codeword_r[RS_N-1:RS_K]};

  // Sum each parity bit as one tree
  for (genvar row = 0; row < PARITY_W; row++) begin : g_parity
    assign parity_word[row/GF_M][row%GF_M] = ^(STEP_MATRIX[row] & step_in);
  end

  always_comb begin
    codeword_nxt = codeword_r;
    if (i_clear) begin
      codeword_nxt = '0;
    end else if (i_init) begin
      codeword_nxt[RS_N-1:RS_K] = '0;
    end else if (i_word_valid) begin
      // Shift the message up by one word
      for (int unsigned j = 0; j < RS_K - SYMS_PER_WORD; j++) begin
        codeword_nxt[j] = codeword_r[j+SYMS_PER_WORD];
      end
      for (int unsigned s = 0; s < SYMS_PER_WORD; s++) begin
        codeword_nxt[RS_K-SYMS_PER_WORD+s] = i_word[GF_M*s+:GF_M];
      end
      codeword_nxt[RS_N-1:RS_K] = parity_word;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      codeword_r <= '0;
    end else begin
      codeword_r <= codeword_nxt;
    end
  end

  assign o_codeword = codeword_r;

`ifndef SYNTHESIS
  a_clear_zeroes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_clear |=> (codeword_r == '0));

  a_single_action :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_init && i_word_valid));
`endif

endmodule
