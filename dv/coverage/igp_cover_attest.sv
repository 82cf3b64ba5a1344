// Attest command cover points

module igp_cover_attest
  import igp_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input logic    i_cmd_pop,
    input opcode_e i_cmd_opcode,
    input logic    i_res_push,
    input result_t i_result
);

  // Take every point into flops of its own, which read the bound signals before the
  // edge updates them. Nothing is counted at the first edge, before the flops hold
  // defined values.
  logic armed_r = 1'b0;
  logic pop_r;
  opcode_e pop_opcode_r;
  logic push_r;
  result_t result_r;

  always_ff @(posedge i_clk) begin
    armed_r <= 1'b1;
    pop_r <= i_rst_n && i_cmd_pop;
    pop_opcode_r <= i_cmd_opcode;
    push_r <= i_rst_n && i_res_push;
    result_r <= i_result;
  end

  // Each new opcode starts, and posts each result it can reach at the top level.
  // ERR_RETRY needs r = 0 or s = 0, which only chosen values reach, so the engine's
  // own points count it.
  covergroup attest_command_cg @(posedge i_clk);
    start: coverpoint pop_opcode_r iff (armed_r && pop_r) {
      bins measure = {OP_MEASURE};
      bins attest_key = {OP_ATTEST_KEY};
      bins attest_sign = {OP_ATTEST_SIGN};
    }
    measure: coverpoint result_r.status iff (armed_r && push_r && (result_r.opcode == OP_MEASURE)) {
      bins ok = {ST_OK};
      bins err_locked = {ST_ERR_LOCKED};
    }
    attest_key: coverpoint result_r.status iff (
        armed_r && push_r && (result_r.opcode == OP_ATTEST_KEY)) {
      bins ok = {ST_OK};
      bins err_no_root = {ST_ERR_NO_ROOT};
      bins err_fault = {ST_ERR_FAULT};
    }
    attest_sign: coverpoint result_r.status iff (
        armed_r && push_r && (result_r.opcode == OP_ATTEST_SIGN)) {
      bins ok = {ST_OK};
      bins err_no_root = {ST_ERR_NO_ROOT};
      bins err_fault = {ST_ERR_FAULT};
    }
  endgroup

  attest_command_cg attest_command_points = new();

endmodule
