// RM feed index check

module igp_feed_check
  import igp_pkg::*;
#(
    parameter int unsigned INDEX_W = SYM_INDEX_W
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_clear,
    input  logic               i_feed_valid,
    input  logic               i_feed_ready,
    input  logic [INDEX_W-1:0] i_feed_index,
    output logic               o_error
);

  logic               accept;
  logic [INDEX_W-1:0] count_r;
  logic [INDEX_W-1:0] count_nxt;
  logic               error_r;
  logic               error_nxt;

  assign accept = i_feed_valid && i_feed_ready;

  // Count transfers and hold any index that is off the count
  always_comb begin
    count_nxt = count_r;
    error_nxt = error_r;
    if (i_clear) begin
      count_nxt = '0;
      error_nxt = 1'b0;
    end else if (accept) begin
      count_nxt = count_r + 1'b1;
      if (i_feed_index != count_r) error_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      error_r <= 1'b0;
    end else begin
      count_r <= count_nxt;
      error_r <= error_nxt;
    end
  end

  assign o_error = error_r;

  // Check the clear, the sticky error and every index
  a_clear_zeroes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_clear || ((count_nxt == '0) && !error_nxt));

  a_error_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !error_r || i_clear || error_nxt);

  a_index_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(accept && !i_clear && (i_feed_index != count_r)) || error_nxt);

endmodule
