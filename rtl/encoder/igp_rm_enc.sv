// RM(1,6) block encoder

module igp_rm_enc
  import igp_pkg::*;
(
    input  logic [GF_M-1:0] i_symbol,
    input  logic            i_bit,
    output logic [RM_N-1:0] o_bits
);

  // Bit k is the parity of the symbol AND k, plus the level-2 bit
  always_comb begin
    for (int unsigned k = 0; k < RM_N; k++) begin
      o_bits[k] = i_bit ^ (^(i_symbol & RM_M'(k)));
    end
  end

endmodule
