// Decode outcome cover points

module igp_cover_decode
  import igp_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input logic    i_gmd_done,
    input logic    i_gmd_fail,
    input logic    i_res_push,
    input result_t i_result
);

  // Take every point into flops of its own, as the other cover modules do. A decode
  // that passes both levels is held until the next result, where a failed tag shows
  // that one of its levels decoded a wrong word.
  logic armed_r = 1'b0;
  logic passed_r;
  logic push_r;
  logic decoded_r;
  result_t result_r;

  always_ff @(posedge i_clk) begin
    armed_r <= 1'b1;
    if (!i_rst_n || i_res_push) passed_r <= 1'b0;
    else if (i_gmd_done) passed_r <= !i_gmd_fail;
    push_r <= i_rst_n && i_res_push;
    decoded_r <= passed_r;
    result_r <= i_result;
  end

  covergroup decode_cg @(posedge i_clk);
    wrong_decode: coverpoint result_r.status iff (armed_r && push_r && decoded_r) {
      bins err_tag = {ST_ERR_TAG};
    }
    decode_failed: coverpoint result_r.status iff (armed_r && push_r && !decoded_r) {
      bins err_decode = {ST_ERR_DECODE};
    }
  endgroup

  decode_cg outcome_cg = new();

endmodule
