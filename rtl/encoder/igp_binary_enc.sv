// Level-2 [47,23] encoder and codeword register

module igp_binary_enc
  import igp_pkg::*;
#(
    parameter int unsigned WORD_INDEX_W = $clog2(MSG_WORDS)
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_clear,
    input  logic                    i_init,
    input  logic                    i_word_valid,
    input  logic [WORD_INDEX_W-1:0] i_word_index,
    input  logic [  PUF_WORD_W-1:0] i_word,
    input  logic                    i_step,
    output logic [        RS_N-1:0] o_codeword
);

  // Product of the minimal polynomials of alpha^1, alpha^3, alpha^5 and alpha^7
  localparam int unsigned PARITY_BITS = 24;
  localparam logic [PARITY_BITS:0] GENERATOR = 25'h1DB2777;

  localparam int unsigned MESSAGE_BITS = RS_N - PARITY_BITS;
  localparam int unsigned FIRST_BIT = GF_M * RS_K;

  logic [RS_N-1:0] codeword_r;
  logic [RS_N-1:0] codeword_nxt;
  logic feedback;

  // Bit 0 is the highest power, so it enters the division first
  assign feedback = codeword_r[0] ^ codeword_r[MESSAGE_BITS];

  always_comb begin
    codeword_nxt = codeword_r;

    // Zero the parity of a new codeword
    if (i_init) begin
      codeword_nxt[RS_N-1:MESSAGE_BITS] = '0;
    end

    // Take the message bits that follow the level-1 symbols
    if (i_word_valid) begin
      for (int unsigned j = 0; j < MESSAGE_BITS; j++) begin
        if (i_word_index == WORD_INDEX_W'((FIRST_BIT + j) / PUF_WORD_W)) begin
          codeword_nxt[j] = i_word[(FIRST_BIT+j)%PUF_WORD_W];
        end
      end
    end

    // Divide by g2(x) one bit per step while the message rotates past bit 0
    if (i_step) begin
      for (int unsigned j = 0; j < MESSAGE_BITS - 1; j++) begin
        codeword_nxt[j] = codeword_r[j+1];
      end
      codeword_nxt[MESSAGE_BITS-1] = codeword_r[0];
      for (int unsigned t = 0; t < PARITY_BITS - 1; t++) begin
        codeword_nxt[MESSAGE_BITS+t] = codeword_r[MESSAGE_BITS+t+1] ^
            (GENERATOR[PARITY_BITS-1-t] & feedback);
      end
      codeword_nxt[RS_N-1] = GENERATOR[0] & feedback;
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
