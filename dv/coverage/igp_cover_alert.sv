// Alert cover points

module igp_cover_alert (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [3:0] i_recov_event,
    input logic       i_fsm_err,
    input logic       i_fsm_mismatch,
    input logic       i_fault_posted,
    input logic       i_fault_cause,
    input logic       i_lockstep_cause,
    input logic       i_keystream_cause
);

  // Take every point into flops of its own, which read the bound signals before the
  // edge updates them. Nothing is counted at the first edge, before the flops hold
  // defined values.
  logic armed_r = 1'b0;
  logic [3:0] recov_r;
  logic fsm_err_r;
  logic mismatch_r;
  logic fault_new_r;
  logic fault_set_r;
  logic lockstep_cause_r;
  logic lockstep_set_r;
  logic keystream_cause_r;
  logic keystream_set_r;

  always_ff @(posedge i_clk) begin
    armed_r <= 1'b1;
    recov_r <= i_rst_n ? i_recov_event : '0;
    fsm_err_r <= i_rst_n && i_fsm_err;
    mismatch_r <= i_rst_n && i_fsm_mismatch;
    fault_new_r <= i_rst_n && i_fault_posted && !i_fault_cause;
    fault_set_r <= i_rst_n && fault_new_r && i_fault_cause;
    lockstep_cause_r <= i_rst_n && i_lockstep_cause;
    lockstep_set_r <= i_rst_n && i_lockstep_cause && !lockstep_cause_r;
    keystream_cause_r <= i_rst_n && i_keystream_cause;
    keystream_set_r <= i_rst_n && i_keystream_cause && !keystream_cause_r;
  end

  // Recoverable causes
  c_recov_power :
  cover property (@(posedge i_clk) armed_r && recov_r[0]);

  c_recov_health :
  cover property (@(posedge i_clk) armed_r && recov_r[1]);

  c_recov_bus :
  cover property (@(posedge i_clk) armed_r && recov_r[2]);

  c_recov_sideload :
  cover property (@(posedge i_clk) armed_r && recov_r[3]);

  // Fatal causes
  c_fatal_fsm :
  cover property (@(posedge i_clk) armed_r && fsm_err_r);

  c_fatal_mismatch :
  cover property (@(posedge i_clk) armed_r && mismatch_r);

  // A posted ERR_FAULT sets the fault cause at the next edge. It is a covergroup because
  // the tests that post the fault call $assertoff, which in Verilator 5.052 stops every
  // cover property of the model.
  covergroup fault_cg @(posedge i_clk);
    cause: coverpoint fault_set_r iff (armed_r) {bins set = {1'b1};}
  endgroup

  fault_cg fault_points = new();

  // ALERT_CAUSE.lockstep rises, for the same reason a covergroup
  covergroup lockstep_cause_cg @(posedge i_clk);
    cause: coverpoint lockstep_set_r iff (armed_r) {bins set = {1'b1};}
  endgroup

  lockstep_cause_cg lockstep_cause_points = new();

  // ALERT_CAUSE.keystream rises, for the same reason a covergroup
  covergroup keystream_cause_cg @(posedge i_clk);
    cause: coverpoint keystream_set_r iff (armed_r) {bins set = {1'b1};}
  endgroup

  keystream_cause_cg keystream_cause_points = new();

endmodule
