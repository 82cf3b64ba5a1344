// Reed-Solomon syndrome accumulator

module igp_rs_syndrome
  import igp_rs_pkg::*;
#(
    parameter int unsigned M = 6,
    parameter int unsigned POLY = 'h43,
    parameter int unsigned NSYM = 8
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_clear,
    input  logic                   i_valid,
    input  logic [   M-1:0]        i_sym,
    output logic [NSYM-1:0][M-1:0] o_syndromes
);

  logic [NSYM-1:0][M-1:0] syndrome_r;
  logic [NSYM-1:0][M-1:0] syndrome_nxt;
  logic [NSYM-1:0][M-1:0] scaled;

  // Scale each syndrome by its root alpha^(k+1)
  for (genvar k = 0; k < NSYM; k++) begin : g_root
    igp_gf_mul #(
        .M   (M),
        .POLY(POLY)
    ) u_root_mul (
        .i_a(syndrome_r[k]),
        .i_b(M'(gf_alpha_pow(M, POLY, k + 1))),
        .o_p(scaled[k])
    );
  end

  // Horner step, one symbol per valid
  always_comb begin
    syndrome_nxt = syndrome_r;
    if (i_clear) begin
      syndrome_nxt = '0;
    end else if (i_valid) begin
      for (int unsigned k = 0; k < NSYM; k++) begin
        syndrome_nxt[k] = scaled[k] ^ i_sym;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      syndrome_r <= '0;
    end else begin
      syndrome_r <= syndrome_nxt;
    end
  end

  assign o_syndromes = syndrome_r;

  // A clear zeroes the syndromes, checked on the next values
  a_clear_zeroes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_clear || (syndrome_nxt == '0));

endmodule
