// RS(47,39) encoder and level-1 codeword register

module igp_rs_enc
  import igp_pkg::*;
#(
    parameter int unsigned WORD_INDEX_W = $clog2(MSG_WORDS)
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_clear,
    input  logic                              i_init,
    input  logic                              i_word_valid,
    input  logic [WORD_INDEX_W-1:0]           i_word_index,
    input  logic [  PUF_WORD_W-1:0]           i_word,
    input  logic                              i_step,
    output logic [        RS_N-1:0][GF_M-1:0] o_codeword
);

  localparam int unsigned MESSAGE_BITS = GF_M * RS_K;

  typedef logic [RS_NSYM:0][GF_M-1:0] generator_t;

  // Multiply by a field element, shifting and reducing once per bit of the factor
  function automatic logic [GF_M-1:0] times(logic [GF_M-1:0] value, logic [GF_M-1:0] factor);
    logic [GF_M-1:0] product;
    logic [GF_M-1:0] shifted;
    product = '0;
    shifted = value;
    for (int unsigned i = 0; i < GF_M; i++) begin
      if (factor[i]) begin
        product = product ^ shifted;
      end
      shifted = (shifted << 1) ^ (GF_M'(GF_POLY) & {GF_M{shifted[GF_M-1]}});
    end
    return product;
  endfunction

  // Expand (x + alpha^1) ... (x + alpha^8), entry i is the coefficient of x^i
  function automatic generator_t rs_generator();
    generator_t g;
    logic [GF_M-1:0] root;
    g = '0;
    g[0] = GF_M'(1);
    root = GF_M'(1);
    for (int unsigned k = 1; k <= RS_NSYM; k++) begin
      root = times(root, GF_M'(2));
      for (int unsigned i = RS_NSYM; i > 0; i--) begin
        g[i] = g[i-1] ^ times(g[i], root);
      end
      g[0] = times(g[0], root);
    end
    return g;
  endfunction

  localparam generator_t GENERATOR = rs_generator();

  logic [RS_N-1:0][GF_M-1:0] codeword_r;
  logic [RS_N-1:0][GF_M-1:0] codeword_nxt;
  logic [GF_M-1:0] feedback;

  // Symbol 0 is the highest power, so it enters the division first
  assign feedback = codeword_r[0] ^ codeword_r[RS_K];

  always_comb begin
    codeword_nxt = codeword_r;

    // Zero the parity of a new codeword
    if (i_init) begin
      codeword_nxt[RS_N-1:RS_K] = '0;
    end

    // Write each word into the message bits it carries
    if (i_word_valid) begin
      for (int unsigned i = 0; i < MESSAGE_BITS; i++) begin
        if (i_word_index == WORD_INDEX_W'(i / PUF_WORD_W)) begin
          codeword_nxt[i/GF_M][i%GF_M] = i_word[i%PUF_WORD_W];
        end
      end
    end

    // Divide by g(x) one symbol per step while the message rotates past symbol 0
    if (i_step) begin
      for (int unsigned j = 0; j < RS_K - 1; j++) begin
        codeword_nxt[j] = codeword_r[j+1];
      end
      codeword_nxt[RS_K-1] = codeword_r[0];
      for (int unsigned t = 0; t < RS_NSYM - 1; t++) begin
        codeword_nxt[RS_K+t] = codeword_r[RS_K+t+1] ^ times(feedback, GENERATOR[RS_NSYM-1-t]);
      end
      codeword_nxt[RS_N-1] = times(feedback, GENERATOR[0]);
    end

    if (i_clear) begin
      codeword_nxt = '0;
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_init, i_word_valid, i_step}
  ));
`endif

endmodule
