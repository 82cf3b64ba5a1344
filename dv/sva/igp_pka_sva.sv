// Engine timing, result lane and zeroize checks

module igp_pka_sva
  import igp_pkg::*;
(
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input logic                                   i_clear,
    input logic                                   i_zeroize,
    input logic                                   i_start,
    input pka_step_e                              i_step,
    input logic                                   i_sign,
    input pka_hash_e                              i_hash,
    input logic                                   i_lane_ready,
    input logic                                   i_out_valid,
    input logic                                   i_ent_ack,
    input logic                                   i_wram_gnt,
    input logic                                   i_done,
    input logic                                   i_busy,
    input logic                                   i_lane_valid,
    input logic                                   i_lane_last,
    input logic                                   i_measure_valid,
    input logic         [        LANE_W-1:0]      i_measure_lane,
    input logic                                   i_ent_req,
    input logic                                   i_wram_req,
    input logic                                   i_wram_we,
    input logic         [   WRAM_ADDR_W-1:0]      i_wram_addr,
    input logic         [   WRAM_DATA_W-1:0]      i_wram_wmask,
    input logic                                   i_clk_req,
    input logic                                   i_fsm_err,
    input logic                                   i_status_load,
    input logic                                   i_code_write,
    input logic                                   i_out_load,
    input logic                                   i_idle,
    input pka_hash_e                              i_hash_held,
    input unit_status_e                           i_status,
    input logic         [NUM_PKA_CHECKS-1:0][1:0] i_codes,
    input logic         [         OUT_W-1:0]      i_out,
    input logic                                   i_alu_empty,
    input logic         [   LADDER_BITS-1:0]      i_scalar,
    input logic         [   LADDER_BITS-1:0]      i_executed,
    input logic                                   i_seq_idle,
    input logic         [               8:0]      i_pc
);

  localparam logic [63:0] MIX_FACTOR = 64'h9e37_79b9_7f4a_7c15;
  localparam logic [63:0] MIX_OFFSET = 64'h632b_e59b_d9b4_e019;

  function automatic logic [63:0] mix(input logic [63:0] state, input logic [63:0] value);
    logic [63:0] product;
    product = (state ^ value) * MIX_FACTOR + MIX_OFFSET;
    return {product[40:0], product[63:41]} ^ (product >> 29);
  endfunction

  // Handshake inputs and control outputs of the current cycle
  logic [63:0] input_word;
  logic [63:0] output_word;

  assign input_word = {60'd0, i_lane_ready, i_out_valid, i_ent_ack, i_wram_gnt};
  assign output_word = 64'({
    i_wram_addr,
    i_wram_we,
    i_wram_req,
    i_ent_req,
    i_measure_valid,
    i_lane_last,
    i_lane_valid,
    i_done,
    i_busy,
    i_clk_req,
    i_fsm_err,
    i_status_load,
    i_code_write,
    i_out_load,
    i_wram_wmask[WRAM_DATA_W-1],
    i_wram_wmask[0],
    ^i_wram_wmask
  });

  // Sign each step from its start to its done: its inputs, its outputs and its length.
  // A clear, a zeroize or a reset drops the step.
  logic taking_start;
  logic wipe;
  logic active_r;
  logic [63:0] input_sign_r;
  logic [63:0] output_sign_r;
  logic [31:0] length_r;
  logic [63:0] key_r;
  logic [63:0] input_sign_next;
  logic [63:0] output_sign_next;
  logic [63:0] input_sign_first;
  logic [63:0] output_sign_first;
  logic [95:0] step_value;
  logic step_end;
  logic mismatch_r;
  logic compared_r;
  logic [95:0] seen[logic [127:0]];
  int unsigned steps = 0;
  int unsigned compared = 0;
  int unsigned compared_runs = 0;

  assign taking_start = i_idle && i_start && !i_clear && !i_zeroize;
  assign wipe = i_clear || i_zeroize;
  assign input_sign_next = mix(input_sign_r, input_word);
  assign output_sign_next = mix(mix(output_sign_r, output_word), i_wram_wmask);
  assign input_sign_first = mix(64'd0, input_word);
  assign output_sign_first = mix(mix(64'd0, output_word), i_wram_wmask);
  assign step_end = active_r && i_done && !wipe;
  assign step_value = {length_r + 32'd1, output_sign_next};

  // Record the first step of each key and compare every later one. A step may start in
  // the done cycle of the one before.
  always_ff @(posedge i_clk) begin
    mismatch_r <= 1'b0;
    compared_r <= 1'b0;
    if (!i_rst_n || wipe) begin
      active_r <= 1'b0;
    end else begin
      if (step_end) begin
        active_r <= 1'b0;
        steps <= steps + 1;
        if (seen.exists({key_r, input_sign_next})) begin
          compared <= compared + 1;
          if (key_r[5:4] == PKA_RUN) compared_runs <= compared_runs + 1;
          compared_r <= 1'b1;
          mismatch_r <= (seen[{key_r, input_sign_next}] != step_value);
        end else begin
          seen[{key_r, input_sign_next}] = step_value;
        end
      end else if (active_r) begin
        input_sign_r  <= input_sign_next;
        output_sign_r <= output_sign_next;
        length_r      <= length_r + 32'd1;
      end
      if (taking_start) begin
        active_r      <= 1'b1;
        key_r         <= {58'd0, i_step, i_sign, i_hash};
        input_sign_r  <= input_sign_first;
        output_sign_r <= output_sign_first;
        length_r      <= 32'd1;
      end
    end
  end

  // Antecedents that span an edge also check the reset, because a reset held low for one
  // edge only has risen again before the assertions run at that edge

  // Two steps of the same kind, command and operation that see the same handshake
  // inputs give the same outputs in every cycle and take as long, whatever their data
  a_step_trace :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !mismatch_r);

  c_step_compared :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) compared_r);

  // MEASURE result lanes leave only in the output of a PH_MEASURE operation
  a_measure_lane_public :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_measure_valid || (i_measure_lane != '0)) |-> i_measure_valid && (i_hash_held == PH_MEASURE));

  // A zeroize empties the output register, the ALU, the scalar and executed-scalar
  // registers, the sequencer and the codes by the next cycle, and nothing leaves the
  // engine from the second cycle on
  a_zeroize_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_zeroize |=> (i_out == '0) && i_alu_empty && (i_scalar == '0) &&
      (i_executed == '0) && i_seq_idle && (i_pc == '0) && i_idle &&
      (i_codes == {NUM_PKA_CHECKS{CODE_BAD}}) && (i_status == UNIT_CHECK));

  a_zeroize_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_zeroize ##1 i_zeroize |-> !i_wram_req && !i_ent_req && !i_lane_valid &&
      !i_measure_valid && !i_done);

  final begin
    $display(
        "igp_pka_sva: %0d engine steps, %0d compared with an earlier step of the same inputs (%0d runs)",
        steps, compared, compared_runs);
  end

endmodule

bind igp_pka igp_pka_sva u_pka_sva (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_clear        (i_clear),
    .i_zeroize      (i_zeroize),
    .i_start        (i_start),
    .i_step         (i_step),
    .i_sign         (i_sign),
    .i_hash         (i_hash),
    .i_lane_ready   (i_lane_ready),
    .i_out_valid    (i_out_valid),
    .i_ent_ack      (i_ent_ack),
    .i_wram_gnt     (i_wram_gnt),
    .i_done         (o_done),
    .i_busy         (o_busy),
    .i_lane_valid   (o_lane_valid),
    .i_lane_last    (o_lane_last),
    .i_measure_valid(o_measure_valid),
    .i_measure_lane (o_measure_lane),
    .i_ent_req      (o_ent_req),
    .i_wram_req     (o_wram_req),
    .i_wram_we      (o_wram_we),
    .i_wram_addr    (o_wram_addr),
    .i_wram_wmask   (o_wram_wmask),
    .i_clk_req      (o_clk_req),
    .i_fsm_err      (o_fsm_err),
    .i_status_load  (seq_end || wipe || seq_start),
    .i_code_write   (code_write),
    .i_out_load     (out_load),
    .i_idle         (fsm_r[0]),
    .i_hash_held    (hash_r),
    .i_status       (o_status),
    .i_codes        (o_codes),
    .i_out          (o_out),
    .i_alu_empty    (u_alu.o_empty),
    .i_scalar       (u_alu.scalar_r),
    .i_executed     (u_alu.executed_r),
    .i_seq_idle     (u_seq.fsm_r[0]),
    .i_pc           (u_seq.pc_r)
);
