// Accumulator copied twice in the copy check case

module igp_copy_unit (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic [7:0] i_data,
    output logic [7:0] o_sum
);

  logic [7:0] sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_r <= '0;
    end else begin
      sum_r <= sum_r + i_data;
    end
  end

  assign o_sum = sum_r;

endmodule
