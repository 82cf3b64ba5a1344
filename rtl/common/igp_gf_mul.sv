// GF(2^M) multiplier

module igp_gf_mul #(
    parameter int unsigned M = 6,
    parameter int unsigned POLY = 'h43
) (
    input  logic [M-1:0] i_a,
    input  logic [M-1:0] i_b,
    output logic [M-1:0] o_p
);

  logic [M-1:0] partial[M+1];

  // Shift-and-add, reducing after every shift
  always_comb begin
    partial[0] = '0;
    for (int i = 0; i < M; i++) begin
      partial[i+1] = partial[i] ^ (i_b[i] ? shifted(i_a, i) : '0);
    end
  end

  assign o_p = partial[M];

  function automatic logic [M-1:0] shifted(logic [M-1:0] value, int count);
    logic [M-1:0] acc;
    acc = value;
    for (int k = 0; k < count; k++) begin
      acc = acc[M-1] ? ((acc << 1) ^ M'(POLY)) : (acc << 1);
    end
    return acc;
  endfunction

endmodule
