// Masked chi share proof

module keccak_chi_harness
  import igp_pkg::*;
  import igp_keccak_pkg::*;
(
    input quarter_t i_quarter_a,
    input quarter_t i_quarter_b,
    input quarter_t i_rand
);

  localparam int unsigned COLUMNS = 5;

  quarter_t cross_a;
  quarter_t cross_b;
  quarter_t chi_a;
  quarter_t chi_b;
  quarter_t plain;
  quarter_t expected;

  // Form and write the same quarter, as the unit does one step apart. The unit writes
  // no bit of a quarter between the two steps, so the registered cross terms are
  // replaced here by the products themselves.
  igp_keccak_chi u_chi (
      .i_form_a   (i_quarter_a),
      .i_form_b   (i_quarter_b),
      .i_rand     (i_rand),
      .o_cross_a  (cross_a),
      .o_cross_b  (cross_b),
      .i_quarter_a(i_quarter_a),
      .i_quarter_b(i_quarter_b),
      .i_cross_a  (cross_a),
      .i_cross_b  (cross_b),
      .o_quarter_a(chi_a),
      .o_quarter_b(chi_b)
  );

  // Compute plain chi of the joined input
  assign plain = i_quarter_a ^ i_quarter_b;

  always_comb begin
    for (int y = 0; y < COLUMNS; y++) begin
      for (int x = 0; x < COLUMNS; x++) begin
        expected[x+COLUMNS*y] = plain[x+COLUMNS*y] ^
            (~plain[(x+1)%COLUMNS+COLUMNS*y] & plain[(x+2)%COLUMNS+COLUMNS*y]);
      end
    end
  end

  // The joined output shares are plain chi for every input and random bit
  always_comb begin
    a_chi_shares : assert ((chi_a ^ chi_b) == expected);
  end

endmodule
