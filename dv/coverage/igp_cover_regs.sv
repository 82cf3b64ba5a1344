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

  covergroup status_cg @(posedge i_clk);
    status: coverpoint i_result.status iff (i_rst_n && i_res_push) {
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
    refused: coverpoint i_result.opcode iff (
        i_rst_n && i_res_push && (i_result.status == ST_ERR_LOCKED)) {
      bins enroll = {OP_ENROLL};
      bins reconstruct = {OP_RECONSTRUCT};
      bins derive = {OP_DERIVE};
    }
  endgroup

  status_cg status_points = new();
  locked_cg locked_points = new();

  // Queue limits
  c_cmd_full_refuses_push :
  cover property (@(posedge i_clk) i_rst_n && i_push_refused_full);

  c_res_full_holds_dispatch :
  cover property (@(posedge i_clk) i_rst_n && i_res_full && !i_cmd_empty && !i_active);

endmodule
