// Masked Keccak chi of one quarter

module igp_keccak_chi
  import igp_pkg::*;
  import igp_keccak_pkg::*;
(
    input  quarter_t i_form_a,
    input  quarter_t i_form_b,
    input  quarter_t i_rand,
    output quarter_t o_cross_a,
    output quarter_t o_cross_b,
    input  quarter_t i_quarter_a,
    input  quarter_t i_quarter_b,
    input  quarter_t i_cross_a,
    input  quarter_t i_cross_b,
    output quarter_t o_quarter_a,
    output quarter_t o_quarter_b
);

  localparam int unsigned COLUMNS = 5;

  // Lane (x, y) takes (x + 1, y) inverted and (x + 2, y)
  for (genvar y = 0; y < COLUMNS; y++) begin : g_row
    for (genvar x = 0; x < COLUMNS; x++) begin : g_bit
      localparam int unsigned SELF = x + COLUMNS * y;
      localparam int unsigned NEXT = (x + 1) % COLUMNS + COLUMNS * y;
      localparam int unsigned FAR = (x + 2) % COLUMNS + COLUMNS * y;

      // Cross-domain products, masked by one fresh bit shared by both
      assign o_cross_a[SELF] = (~i_form_a[NEXT] & i_form_b[FAR]) ^ i_rand[SELF];
      assign o_cross_b[SELF] = (i_form_b[NEXT] & i_form_a[FAR]) ^ i_rand[SELF];

      // Own term, inner-domain product and registered cross term
      assign o_quarter_a[SELF] = i_quarter_a[SELF] ^ (~i_quarter_a[NEXT] & i_quarter_a[FAR]) ^
          i_cross_a[SELF];
      assign o_quarter_b[SELF] = i_quarter_b[SELF] ^ (i_quarter_b[NEXT] & i_quarter_b[FAR]) ^
          i_cross_b[SELF];
    end
  end

endmodule
