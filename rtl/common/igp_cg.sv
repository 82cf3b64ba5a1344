// Clock gate wrapper

module igp_cg (
    input  logic i_clk,
    input  logic i_en,
    input  logic i_test_en,
    output logic o_clk
);

  // Library clock gate for synthesis and layout, latch model elsewhere
`ifdef IGP_SG13G2
  igp_cg_cell_sg13g2 u_cell (
      .i_clk(i_clk),
      .i_en (i_en | i_test_en),
      .o_clk(o_clk)
  );
`else
  igp_cg_cell u_cell (
      .i_clk(i_clk),
      .i_en (i_en | i_test_en),
      .o_clk(o_clk)
  );
`endif

endmodule
