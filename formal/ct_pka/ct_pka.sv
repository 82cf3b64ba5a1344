// Public-key engine two-copy timing harness

module ct_pka
  import igp_pkg::*;
  import igp_pka_pkg::*;
#(
    parameter int unsigned LADDER_COUNT = LADDER_BITS,
    parameter int unsigned EXP_COUNT = EXP_BITS,
    parameter bit ALU_SCHEDULE = 1'b0,
    parameter bit COVER_RUN = 1'b0
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_clear,
    input logic                        i_zeroize,
    input logic                        i_start,
    input pka_step_e                   i_step,
    input logic                        i_sign,
    input pka_hash_e                   i_hash,
    input logic                        i_lane_ready,
    input logic                        i_out_valid,
    input logic                        i_ent_ack,
    input logic                        i_wram_gnt,
    input logic      [  MEASURE_W-1:0] i_measure_first,
    input logic      [    LABEL_W-1:0] i_label_first,
    input logic      [     LANE_W-1:0] i_out_a_first,
    input logic      [     LANE_W-1:0] i_out_b_first,
    input logic      [           31:0] i_ent_data_first,
    input logic      [WRAM_DATA_W-1:0] i_wram_rdata_first,
    input logic      [  MEASURE_W-1:0] i_measure_second,
    input logic      [    LABEL_W-1:0] i_label_second,
    input logic      [     LANE_W-1:0] i_out_a_second,
    input logic      [     LANE_W-1:0] i_out_b_second,
    input logic      [           31:0] i_ent_data_second,
    input logic      [WRAM_DATA_W-1:0] i_wram_rdata_second
);

  logic                                   done_first;
  unit_status_e                           status_first;
  logic         [NUM_PKA_CHECKS-1:0][1:0] codes_first;
  logic                                   busy_first;
  logic                                   lane_valid_first;
  logic         [        LANE_W-1:0]      lane_first;
  logic                                   lane_last_first;
  logic                                   measure_valid_first;
  logic         [        LANE_W-1:0]      measure_lane_first;
  logic                                   ent_req_first;
  logic                                   wram_req_first;
  logic                                   wram_we_first;
  logic         [   WRAM_ADDR_W-1:0]      wram_addr_first;
  logic         [   WRAM_DATA_W-1:0]      wram_wdata_first;
  logic         [   WRAM_DATA_W-1:0]      wram_wmask_first;
  logic         [         OUT_W-1:0]      out_first;
  logic                                   fsm_err_first;
  logic                                   clk_req_first;

  logic                                   done_second;
  unit_status_e                           status_second;
  logic         [NUM_PKA_CHECKS-1:0][1:0] codes_second;
  logic                                   busy_second;
  logic                                   lane_valid_second;
  logic         [        LANE_W-1:0]      lane_second;
  logic                                   lane_last_second;
  logic                                   measure_valid_second;
  logic         [        LANE_W-1:0]      measure_lane_second;
  logic                                   ent_req_second;
  logic                                   wram_req_second;
  logic                                   wram_we_second;
  logic         [   WRAM_ADDR_W-1:0]      wram_addr_second;
  logic         [   WRAM_DATA_W-1:0]      wram_wdata_second;
  logic         [   WRAM_DATA_W-1:0]      wram_wmask_second;
  logic         [         OUT_W-1:0]      out_second;
  logic                                   fsm_err_second;
  logic                                   clk_req_second;

  // Both engines share the control inputs and see their own data
  igp_pka #(
      .LADDER_COUNT(LADDER_COUNT),
      .EXP_COUNT   (EXP_COUNT)
  ) u_first (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_clear),
      .i_zeroize      (i_zeroize),
      .i_start        (i_start),
      .i_step         (i_step),
      .i_sign         (i_sign),
      .i_hash         (i_hash),
      .o_done         (done_first),
      .o_status       (status_first),
      .o_codes        (codes_first),
      .o_busy         (busy_first),
      .i_measure      (i_measure_first),
      .i_label        (i_label_first),
      .o_lane_valid   (lane_valid_first),
      .o_lane         (lane_first),
      .o_lane_last    (lane_last_first),
      .i_lane_ready   (i_lane_ready),
      .i_out_valid    (i_out_valid),
      .i_out_a        (i_out_a_first),
      .i_out_b        (i_out_b_first),
      .o_measure_valid(measure_valid_first),
      .o_measure_lane (measure_lane_first),
      .o_ent_req      (ent_req_first),
      .i_ent_ack      (i_ent_ack),
      .i_ent_data     (i_ent_data_first),
      .o_wram_req     (wram_req_first),
      .o_wram_we      (wram_we_first),
      .o_wram_addr    (wram_addr_first),
      .o_wram_wdata   (wram_wdata_first),
      .o_wram_wmask   (wram_wmask_first),
      .i_wram_gnt     (i_wram_gnt),
      .i_wram_rdata   (i_wram_rdata_first),
      .o_out          (out_first),
      .o_fsm_err      (fsm_err_first),
      .o_clk_req      (clk_req_first)
  );

  igp_pka #(
      .LADDER_COUNT(LADDER_COUNT),
      .EXP_COUNT   (EXP_COUNT)
  ) u_second (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_clear),
      .i_zeroize      (i_zeroize),
      .i_start        (i_start),
      .i_step         (i_step),
      .i_sign         (i_sign),
      .i_hash         (i_hash),
      .o_done         (done_second),
      .o_status       (status_second),
      .o_codes        (codes_second),
      .o_busy         (busy_second),
      .i_measure      (i_measure_second),
      .i_label        (i_label_second),
      .o_lane_valid   (lane_valid_second),
      .o_lane         (lane_second),
      .o_lane_last    (lane_last_second),
      .i_lane_ready   (i_lane_ready),
      .i_out_valid    (i_out_valid),
      .i_out_a        (i_out_a_second),
      .i_out_b        (i_out_b_second),
      .o_measure_valid(measure_valid_second),
      .o_measure_lane (measure_lane_second),
      .o_ent_req      (ent_req_second),
      .i_ent_ack      (i_ent_ack),
      .i_ent_data     (i_ent_data_second),
      .o_wram_req     (wram_req_second),
      .o_wram_we      (wram_we_second),
      .o_wram_addr    (wram_addr_second),
      .o_wram_wdata   (wram_wdata_second),
      .o_wram_wmask   (wram_wmask_second),
      .i_wram_gnt     (i_wram_gnt),
      .i_wram_rdata   (i_wram_rdata_second),
      .o_out          (out_second),
      .o_fsm_err      (fsm_err_second),
      .o_clk_req      (clk_req_second)
  );

  // Start from a reset. The copies power up in unknown states, so checks begin after it.
  logic reset_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge i_clk) reset_seen_r || !i_rst_n);

  // Status loads: the end of a program, a clear, a zeroize or a start
  logic status_load_first;
  logic status_load_second;

  assign status_load_first  = u_first.seq_end || u_first.wipe || u_first.seq_start;
  assign status_load_second = u_second.seq_end || u_second.wipe || u_second.seq_start;

  // Handshake, step, RAM address and timing outputs match in every cycle
  `define SAME_OUTPUT(NAME, FIRST, SECOND) \
    a_``NAME``_equal : assert property (@(posedge i_clk) \
        !reset_seen_r || (FIRST == SECOND));

  `SAME_OUTPUT(done, done_first, done_second)
  `SAME_OUTPUT(busy, busy_first, busy_second)
  `SAME_OUTPUT(lane_valid, lane_valid_first, lane_valid_second)
  `SAME_OUTPUT(lane_last, lane_last_first, lane_last_second)
  `SAME_OUTPUT(measure_valid, measure_valid_first, measure_valid_second)
  `SAME_OUTPUT(ent_req, ent_req_first, ent_req_second)
  `SAME_OUTPUT(wram_req, wram_req_first, wram_req_second)
  `SAME_OUTPUT(wram_we, wram_we_first, wram_we_second)
  `SAME_OUTPUT(wram_addr, wram_addr_first, wram_addr_second)
  `SAME_OUTPUT(wram_wmask, wram_wmask_first, wram_wmask_second)
  `SAME_OUTPUT(fsm_err, fsm_err_first, fsm_err_second)
  `SAME_OUTPUT(clk_req, clk_req_first, clk_req_second)
  `SAME_OUTPUT(status_load, status_load_first, status_load_second)
  `SAME_OUTPUT(code_write, u_first.code_write, u_second.code_write)
  `SAME_OUTPUT(out_load, u_first.out_load, u_second.out_load)
  `SAME_OUTPUT(retry_test, u_first.retry_test, u_second.retry_test)
  `undef SAME_OUTPUT

  // Control registers of the engine and its sequencer match too
  `define SAME_REGISTER(NAME, PATH) \
    a_``NAME``_equal : assert property (@(posedge i_clk) \
        !reset_seen_r || (u_first.PATH == u_second.PATH));

  `SAME_REGISTER(top_state, u_fsm.state_r)
  `SAME_REGISTER(top_sign, sign_r)
  `SAME_REGISTER(top_hash, hash_r)
  `SAME_REGISTER(top_draw, draw_r)
  `SAME_REGISTER(top_lane_index, lane_index_r)
  `SAME_REGISTER(top_lane_valid, lane_valid_r)
  `SAME_REGISTER(top_lane_last, lane_last_r)
  `SAME_REGISTER(top_out_valid, out_valid_r)
  `SAME_REGISTER(top_out_index, out_index_r)
  `SAME_REGISTER(top_done, done_r)
  `SAME_REGISTER(seq_state, u_seq.u_fsm.state_r)
  `SAME_REGISTER(seq_pc, u_seq.pc_r)
  `SAME_REGISTER(seq_instr, u_seq.instr_r)
  `SAME_REGISTER(seq_word, u_seq.word_r)
  `SAME_REGISTER(seq_exponent_bit, u_seq.exponent_bit_r)
  `SAME_REGISTER(seq_count, u_seq.count_r)
  `SAME_REGISTER(seq_loop_start, u_seq.loop_start_r)
  `SAME_REGISTER(seq_loop_count, u_seq.loop_count_r)
  `SAME_REGISTER(seq_loop_modulus, u_seq.loop_modulus_r)
  `SAME_REGISTER(seq_sign, u_seq.sign_r)
  `SAME_REGISTER(seq_load, u_seq.load_r)
  `SAME_REGISTER(seq_load_index, u_seq.load_index_r)
  `SAME_REGISTER(seq_end, u_seq.end_r)

  // With the ALU read, its own schedule matches as well
  if (ALU_SCHEDULE) begin : g_alu
    `SAME_REGISTER(alu_slot, u_alu.slot_r)
    `SAME_REGISTER(alu_iteration, u_alu.iteration_r)
    `SAME_REGISTER(alu_phase, u_alu.phase_r)
    `SAME_REGISTER(alu_tag, u_alu.tag_r)
    `SAME_REGISTER(alu_leaving, u_alu.leaving_r)
    `SAME_REGISTER(alu_move, u_alu.move_r)
    `SAME_REGISTER(alu_mul_chain, u_alu.mul_chain_r)
    `SAME_REGISTER(alu_op_sub, u_alu.op_sub_r)
    `SAME_REGISTER(alu_op_red, u_alu.op_red_r)
    `SAME_REGISTER(alu_op_sel, u_alu.op_sel_r)
    `SAME_REGISTER(alu_op_chain, u_alu.op_chain_r)
    `SAME_REGISTER(alu_op_mul, u_alu.op_mul_r)
    `SAME_REGISTER(alu_minus_one, u_alu.minus_one_r)
  end
  `undef SAME_REGISTER

  // Reach a draw write, a lane and a MEASURE lane with data that differ between the
  // copies
  localparam int unsigned DRAW_WRITE_STATE = 2;

  always_ff @(posedge i_clk) begin
    if (!COVER_RUN && reset_seen_r && i_rst_n) begin
      c_draw_differs :
      cover (u_first.fsm_r[DRAW_WRITE_STATE] && (wram_wdata_first != wram_wdata_second));
      c_lane_differs : cover (lane_valid_first && (lane_first != lane_second));
      c_measure_differs :
      cover (measure_valid_first && (measure_lane_first != measure_lane_second));
    end
  end

  // Run one program from the first cycle after reset, and reach its end with codes and
  // output registers that differ between the copies
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (reset_seen_r && i_rst_n) started_r <= 1'b1;
  end

  always_comb begin
    if (COVER_RUN && reset_seen_r) begin
      assume (i_rst_n && !i_clear && !i_zeroize);
      assume (i_start == !started_r);
      assume (i_step == PKA_RUN);
    end
  end

  always_ff @(posedge i_clk) begin
    if (COVER_RUN && reset_seen_r && i_rst_n) begin
      c_run_differs :
      cover (done_first && (codes_first != codes_second) && (out_first[0] != out_second[0]));
    end
  end

endmodule
