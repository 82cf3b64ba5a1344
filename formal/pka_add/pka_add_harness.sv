// Engine adder proof

module pka_add_harness (
    input logic [63:0] i_a,
    input logic [63:0] i_b,
    input logic        i_carry
);

  // Widths of the engine's adders: add chain, accumulator head, multiplier word and half
  localparam int unsigned NUM_W = 4;
  localparam int unsigned WIDTHS[NUM_W] = '{64, 36, 32, 16};

  for (genvar index = 0; index < NUM_W; index++) begin : g_width
    localparam int unsigned W = WIDTHS[index];
    logic [W:0] sum;
    logic [W:0] expected;

    igp_pka_add #(
        .WIDTH(W)
    ) u_add (
        .i_a    (i_a[W-1:0]),
        .i_b    (i_b[W-1:0]),
        .i_carry(i_carry),
        .o_sum  (sum)
    );

    // Compare with the plain sum
    assign expected = {1'b0, i_a[W-1:0]} + {1'b0, i_b[W-1:0]} + (W + 1)'(i_carry);

    always_comb begin
      a_sum : assert (sum == expected);
    end
  end

endmodule
