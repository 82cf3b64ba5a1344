// SG13G2 clock gate cell

module igp_cg_cell_sg13g2 (
    input  logic i_clk,
    input  logic i_en,
    output logic o_clk
);

  sg13g2_lgcp_1 u_icg (
      .CLK (i_clk),
      .GATE(i_en),
      .GCLK(o_clk)
  );

endmodule
