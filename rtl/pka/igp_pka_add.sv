// Engine prefix adder

module igp_pka_add #(
    parameter int unsigned WIDTH = 64
) (
    input  logic [WIDTH-1:0] i_a,
    input  logic [WIDTH-1:0] i_b,
    input  logic             i_carry,
    output logic [  WIDTH:0] o_sum
);

  localparam int unsigned LEVELS = $clog2(WIDTH);

  logic [LEVELS:0][WIDTH-1:0] generate_bits;
  logic [LEVELS:0][WIDTH-1:0] propagate_bits;
  logic [WIDTH:0] carry;

  // Kogge-Stone carries. The synthesis builds a plain + as a ripple adder, which
  // misses 80 MHz at the slow corner from 40 bits on.
  assign generate_bits[0]  = i_a & i_b;
  assign propagate_bits[0] = i_a ^ i_b;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    for (genvar bit_index = 0; bit_index < WIDTH; bit_index++) begin : g_bit
      if (bit_index >= (1 << level)) begin : g_merge
        assign generate_bits[level+1][bit_index] = generate_bits[level][bit_index] |
            (propagate_bits[level][bit_index] & generate_bits[level][bit_index-(1<<level)]);
        assign propagate_bits[level+1][bit_index] = propagate_bits[level][bit_index] &
            propagate_bits[level][bit_index-(1<<level)];
      end else begin : g_pass
        assign generate_bits[level+1][bit_index]  = generate_bits[level][bit_index];
        assign propagate_bits[level+1][bit_index] = propagate_bits[level][bit_index];
      end
    end
  end

  // Carry into bit i + 1 from bits i to 0 and the carry in
  assign carry[0] = i_carry;
  assign carry[WIDTH:1] = generate_bits[LEVELS] | (propagate_bits[LEVELS] & {WIDTH{i_carry}});

  assign o_sum = {carry[WIDTH], propagate_bits[0] ^ carry[WIDTH-1:0]};

endmodule
