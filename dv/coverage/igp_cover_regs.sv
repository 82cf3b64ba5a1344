// Command and result cover points

module igp_cover_regs
  import igp_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input logic    i_res_push,
    input result_t i_result,
    input logic    i_active,
    input logic    i_cmd_empty,
    input logic    i_res_full,
    input logic    i_push_refused_full
);

  // Take every point into flops of its own, which read the bound signals before the
  // edge updates them. Nothing is counted at the first edge, before the flops hold
  // defined values.
  logic armed_r = 1'b0;
  logic push_r;
  result_t result_r;
  logic refused_full_r;
  logic held_r;

  always_ff @(posedge i_clk) begin
    armed_r <= 1'b1;
    push_r <= i_rst_n && i_res_push;
    result_r <= i_result;
    refused_full_r <= i_rst_n && i_push_refused_full;
    held_r <= i_rst_n && i_res_full && !i_cmd_empty && !i_active;
  end

  covergroup status_cg @(posedge i_clk);
    status: coverpoint result_r.status iff (armed_r && push_r) {
      bins ok = {ST_OK};
      bins err_power = {ST_ERR_POWER};
      bins err_health = {ST_ERR_HEALTH};
      bins err_bus = {ST_ERR_BUS};
      bins err_header = {ST_ERR_HEADER};
      bins err_tag = {ST_ERR_TAG};
      bins err_no_root = {ST_ERR_NO_ROOT};
      bins err_slot_locked = {ST_ERR_SLOT_LOCKED};
      bins err_parent = {ST_ERR_PARENT};
      bins err_locked = {ST_ERR_LOCKED};
      bins err_fault = {ST_ERR_FAULT};
    }
  endgroup

  covergroup locked_cg @(posedge i_clk);
    refused: coverpoint result_r.opcode iff (
        armed_r && push_r && (result_r.status == ST_ERR_LOCKED)) {
      bins enroll = {OP_ENROLL};
      bins reconstruct = {OP_RECONSTRUCT};
      bins derive = {OP_DERIVE};
    }
  endgroup

  status_cg status_points = new();
  locked_cg locked_points = new();

  // Queue limits
  c_cmd_full_refuses_push :
  cover property (@(posedge i_clk) armed_r && refused_full_r);

  c_res_full_holds_dispatch :
  cover property (@(posedge i_clk) armed_r && held_r);

endmodule
