// Engine word multiplier

module igp_pka_mul
  import igp_pka_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_clear,
    input  logic [  WORD_W-1:0] i_x,
    input  logic [  WORD_W-1:0] i_y,
    output logic [2*WORD_W-1:0] o_product
);

  localparam int unsigned HALF_W = WORD_W / 2;

  logic [  WORD_W-1:0] x_r;
  logic [  WORD_W-1:0] y_r;
  logic [  WORD_W-1:0] low_low_r;
  logic [  WORD_W-1:0] low_high_r;
  logic [  WORD_W-1:0] high_low_r;
  logic [  WORD_W-1:0] high_high_r;
  logic [2*WORD_W-1:0] product_r;
  logic [2*WORD_W-1:0] product_nxt;

  // Register the operands
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      x_r <= '0;
      y_r <= '0;
    end else begin
      x_r <= i_x;
      y_r <= i_y;
    end
  end

  // Form the four half-word products
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      low_low_r   <= '0;
      low_high_r  <= '0;
      high_low_r  <= '0;
      high_high_r <= '0;
    end else begin
      low_low_r   <= x_r[HALF_W-1:0] * y_r[HALF_W-1:0];
      low_high_r  <= x_r[HALF_W-1:0] * y_r[WORD_W-1:HALF_W];
      high_low_r  <= x_r[WORD_W-1:HALF_W] * y_r[HALF_W-1:0];
      high_high_r <= x_r[WORD_W-1:HALF_W] * y_r[WORD_W-1:HALF_W];
    end
  end

  // Sum them into the product
  assign product_nxt = {high_high_r, low_low_r} + ((2 * WORD_W)'(low_high_r) << HALF_W) +
      ((2 * WORD_W)'(high_low_r) << HALF_W);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      product_r <= '0;
    end else begin
      product_r <= product_nxt;
    end
  end

  assign o_product = product_r;

`ifndef SYNTHESIS
  logic running;
  assign running = i_rst_n && !i_clear;

  // Product of the operands three cycles before
  a_product :
  assert property (@(posedge i_clk) disable iff (!running) $past(
      running
  ) && $past(
      running, 2
  ) && $past(
      running, 3
  ) |-> (o_product == (2 * WORD_W)'($past(
      i_x, 3
  )) * (2 * WORD_W)'($past(
      i_y, 3
  ))));
`endif

endmodule
