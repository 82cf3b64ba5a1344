// Engine zeroize proof

module pka_zeroize_harness
  import igp_pkg::*;
  import igp_pka_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_cg_test_en,
    input logic      [     NUM_CG-1:0] i_unit_busy,
    input logic      [     NUM_CG-1:0] i_unit_wake,
    input logic      [  NUM_RECOV-1:0] i_recov_event,
    input logic      [  NUM_RECOV-1:0] i_recov_clear,
    input logic      [NUM_FSM_SRC-1:0] i_fsm_err,
    input logic      [    NUM_DUP-1:0] i_fsm_mismatch,
    input logic                        i_fault_posted,
    input logic                        i_lockstep_err,
    input logic                        i_keystream_err,
    input logic                        i_lockstep_defer,
    input logic                        i_zeroize_req,
    input logic                        i_wipe_busy,
    input logic                        i_dispatch_idle,
    input logic                        i_clear,
    input logic                        i_start,
    input pka_step_e                   i_step,
    input logic                        i_sign,
    input pka_hash_e                   i_hash,
    input logic      [  MEASURE_W-1:0] i_measure,
    input logic      [    LABEL_W-1:0] i_label,
    input logic                        i_lane_ready,
    input logic                        i_out_valid,
    input logic      [     LANE_W-1:0] i_out_a,
    input logic      [     LANE_W-1:0] i_out_b,
    input logic                        i_ent_ack,
    input logic      [           31:0] i_ent_data,
    input logic                        i_wram_gnt,
    input logic      [WRAM_DATA_W-1:0] i_wram_rdata
);

  logic zeroize_start;
  logic zeroize_active;
  logic done;
  logic lane_valid;
  logic measure_valid;
  logic ent_req;
  logic wram_req;
  logic [OUT_W-1:0] out;

  // Zeroize flag
  igp_alert_pwr u_alert_pwr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cg_test_en    (i_cg_test_en),
      .i_unit_busy     (i_unit_busy),
      .i_unit_wake     (i_unit_wake),
      .o_cg_en         (),
      .i_recov_event   (i_recov_event),
      .i_recov_clear   (i_recov_clear),
      .i_fsm_err       (i_fsm_err),
      .i_fsm_mismatch  (i_fsm_mismatch),
      .i_fault_posted  (i_fault_posted),
      .i_lockstep_err  (i_lockstep_err),
      .i_keystream_err (i_keystream_err),
      .i_lockstep_defer(i_lockstep_defer),
      .i_zeroize_req   (i_zeroize_req),
      .i_wipe_busy     (i_wipe_busy),
      .i_dispatch_idle (i_dispatch_idle),
      .o_zeroize_start (zeroize_start),
      .o_zeroize_active(zeroize_active),
      .o_recov_cause   (),
      .o_fatal_cause   (),
      .o_recov_new     (),
      .o_alert_recov   (),
      .o_alert_fatal   (),
      .o_fatal         (),
      .o_fsm_err       ()
  );

  // Engine on the flag, as at the top level, with every other input free
  igp_pka u_pka (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_clear),
      .i_zeroize      (zeroize_active),
      .i_start        (i_start),
      .i_step         (i_step),
      .i_sign         (i_sign),
      .i_hash         (i_hash),
      .o_done         (done),
      .o_status       (),
      .o_codes        (),
      .o_busy         (),
      .i_measure      (i_measure),
      .i_label        (i_label),
      .o_lane_valid   (lane_valid),
      .o_lane         (),
      .o_lane_last    (),
      .i_lane_ready   (i_lane_ready),
      .i_out_valid    (i_out_valid),
      .i_out_a        (i_out_a),
      .i_out_b        (i_out_b),
      .o_measure_valid(measure_valid),
      .o_measure_lane (),
      .o_ent_req      (ent_req),
      .i_ent_ack      (i_ent_ack),
      .i_ent_data     (i_ent_data),
      .o_wram_req     (wram_req),
      .o_wram_we      (),
      .o_wram_addr    (),
      .o_wram_wdata   (),
      .o_wram_wmask   (),
      .i_wram_gnt     (i_wram_gnt),
      .i_wram_rdata   (i_wram_rdata),
      .o_out          (out),
      .o_fsm_err      (),
      .o_clk_req      ()
  );

  // Reset in the first cycle, free afterwards
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // Flag in the cycle before
  logic flag_before_r;

  always_ff @(posedge i_clk) begin
    flag_before_r <= i_rst_n && zeroize_active;
  end

  // Output register, executed scalar, ALU and multiplier
  logic datapath_empty;
  assign datapath_empty = (u_pka.out_r == '0) && u_pka.u_alu.o_empty &&
      (u_pka.u_alu.a_r == '0) && (u_pka.u_alu.b_r == '0) && (u_pka.u_alu.acc_r == '0) &&
      (u_pka.u_alu.scalar_r == '0) && (u_pka.u_alu.executed_r == '0) && !u_pka.u_alu.mask_r &&
      (u_pka.u_alu.pending_r == '0) && (u_pka.u_alu.carry_r == '0) &&
      (u_pka.u_alu.low_r == '0) && (u_pka.u_alu.factor_r == '0) &&
      (u_pka.u_alu.u_mul.x_r == '0) && (u_pka.u_alu.u_mul.y_r == '0) &&
      (u_pka.u_alu.u_mul.product_r == '0);

  // Sequencer at its reset state
  logic sequencer_idle;
  assign sequencer_idle = (u_pka.u_seq.u_fsm.state_r == 5'b00001) && (u_pka.u_seq.pc_r == '0) &&
      (u_pka.u_seq.instr_r == '0) && (u_pka.u_seq.word_r == '0) &&
      !u_pka.u_seq.exponent_bit_r && (u_pka.u_seq.count_r == '0) &&
      (u_pka.u_seq.loop_start_r == '0) && (u_pka.u_seq.loop_count_r == '0) &&
      !u_pka.u_seq.loop_modulus_r && !u_pka.u_seq.sign_r && !u_pka.u_seq.load_r &&
      (u_pka.u_seq.load_index_r == '0) && !u_pka.u_seq.end_r;

  // Step control, entropy word, lanes, codes and status at their reset values
  logic control_idle;
  assign control_idle = (u_pka.u_fsm.state_r == 9'b000000001) && !u_pka.sign_r &&
      (u_pka.hash_r == PH_D1) && (u_pka.draw_r == '0) && (u_pka.word_r == '0) &&
      (u_pka.lane_index_r == '0) && (u_pka.lane_r == '0) && !u_pka.lane_valid_r &&
      !u_pka.lane_last_r && !u_pka.out_valid_r && (u_pka.out_lane_r == '0) &&
      (u_pka.out_index_r == '0) && !u_pka.done_r && !u_pka.retry_r &&
      (u_pka.status_r == UNIT_CHECK) && (u_pka.code_r == {NUM_PKA_CHECKS{CODE_BAD}});

  // Empty from the second flag cycle until the flag drops
  a_datapath_empty :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !flag_before_r || !zeroize_active ||
      datapath_empty);

  a_sequencer_idle :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !flag_before_r || !zeroize_active ||
      sequencer_idle);

  a_control_idle :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !flag_before_r || !zeroize_active ||
      control_idle);

  // No request, lane, result lane or done leaves the engine from the second flag cycle.
  // The work RAM and entropy requests of the first flag cycle are not gated, to keep the
  // clear off the ports, and the work RAM wipe of the zeroize follows them.
  a_quiet :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !flag_before_r || !zeroize_active ||
      (!wram_req && !ent_req && !lane_valid && !measure_valid && !done));

  // A zeroize that meets a loaded operand, a drawn word and a lane in flight
  always_ff @(posedge i_clk) begin
    if (!init_r && i_rst_n) begin
      c_operand_in_first_cycle : cover (zeroize_start && (u_pka.u_alu.a_r != '0));
      c_word_in_first_cycle : cover (zeroize_start && (u_pka.word_r != '0));
      c_lane_in_first_cycle : cover (zeroize_start && lane_valid && (u_pka.lane_r != '0));
      c_request_in_first_cycle : cover (zeroize_start && wram_req);
      c_entropy_in_first_cycle : cover (zeroize_start && ent_req);
      c_flag_long : cover (flag_before_r && zeroize_active && datapath_empty && (out == '0));
    end
  end

endmodule
