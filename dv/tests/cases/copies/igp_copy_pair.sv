// Two copies on the same inputs and their comparator

module igp_copy_pair (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic [7:0] i_data,
    output logic [7:0] o_sum,
    output logic       o_mismatch
);

  logic [7:0] sum_a;
  logic [7:0] sum_b;
  logic       mismatch_r;

  igp_copy_unit u_copy_a (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (i_data),
      .o_sum  (sum_a)
  );

  igp_copy_unit u_copy_b (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (i_data),
      .o_sum  (sum_b)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mismatch_r <= 1'b0;
    end else begin
      mismatch_r <= mismatch_r || (sum_a != sum_b);
    end
  end

  assign o_sum = sum_a;
  assign o_mismatch = mismatch_r;

endmodule
