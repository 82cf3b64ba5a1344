// Encoder miter for mutant M97

module m97_miter
  import igp_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_clear,
    input logic                          i_start,
    input encoder_op_e                   i_op,
    input logic                          i_ent_ack,
    input logic                   [31:0] i_ent_data,
    input logic        [SYM_INDEX_W-1:0] i_cw_index,
    input logic                          i_ram_gnt,
    input logic        [WRAM_DATA_W-1:0] i_ram_rdata,
    input logic                          i_feed_ready,
    input logic                          i_level_done,
    input logic               [GF_M-1:0] i_cand_symbol,
    input logic                          i_cand_bit,
    input logic                          i_lane_ready,
    input logic          [REFRESH_W-1:0] i_refresh,
    input logic                          i_refresh_valid
);

  // Outputs of one copy
  typedef struct packed {
    logic busy;
    logic done;
    logic ent_req;
    logic [RM_N-1:0] cw_bits;
    logic ram_req;
    logic ram_we;
    logic [WRAM_ADDR_W-1:0] ram_addr;
    logic [WRAM_DATA_W-1:0] ram_wdata;
    logic [WRAM_DATA_W-1:0] ram_wmask;
    logic feed_valid;
    logic [RM_N-1:0] feed_y;
    logic [CLASS_W*RM_N-1:0] feed_cls;
    logic [FEED_INDEX_W-1:0] feed_index;
    logic [SYM_INDEX_W-1:0] cand_index;
    logic cand_read;
    logic lane_valid;
    logic [LANE_W-1:0] lane_a;
    logic [LANE_W-1:0] lane_b;
    logic lane_last;
    logic fsm_err;
  } outputs_t;

  outputs_t out_design;
  outputs_t out_mutant;

  igp_encoder u_design (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (i_clear),
      .i_start         (i_start),
      .i_op            (i_op),
      .o_busy          (out_design.busy),
      .o_done          (out_design.done),
      .o_ent_req       (out_design.ent_req),
      .i_ent_ack       (i_ent_ack),
      .i_ent_data      (i_ent_data),
      .i_cw_index      (i_cw_index),
      .o_cw_bits       (out_design.cw_bits),
      .o_ram_req       (out_design.ram_req),
      .o_ram_we        (out_design.ram_we),
      .o_ram_addr      (out_design.ram_addr),
      .o_ram_wdata     (out_design.ram_wdata),
      .o_ram_wmask     (out_design.ram_wmask),
      .i_ram_gnt       (i_ram_gnt),
      .i_ram_rdata     (i_ram_rdata),
      .o_feed_valid    (out_design.feed_valid),
      .o_feed_y        (out_design.feed_y),
      .o_feed_cls      (out_design.feed_cls),
      .o_feed_index    (out_design.feed_index),
      .i_feed_ready    (i_feed_ready),
      .i_level_done    (i_level_done),
      .o_cand_index    (out_design.cand_index),
      .i_cand_symbol   (i_cand_symbol),
      .i_cand_bit      (i_cand_bit),
      .o_cand_read     (out_design.cand_read),
      .o_lane_valid    (out_design.lane_valid),
      .o_lane_a        (out_design.lane_a),
      .o_lane_b        (out_design.lane_b),
      .o_lane_last     (out_design.lane_last),
      .i_lane_ready    (i_lane_ready),
      .i_refresh       (i_refresh),
      .i_refresh_valid (i_refresh_valid),
      .o_fsm_err       (out_design.fsm_err)
  );

  igp_encoder_mutant u_mutant (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (i_clear),
      .i_start         (i_start),
      .i_op            (i_op),
      .o_busy          (out_mutant.busy),
      .o_done          (out_mutant.done),
      .o_ent_req       (out_mutant.ent_req),
      .i_ent_ack       (i_ent_ack),
      .i_ent_data      (i_ent_data),
      .i_cw_index      (i_cw_index),
      .o_cw_bits       (out_mutant.cw_bits),
      .o_ram_req       (out_mutant.ram_req),
      .o_ram_we        (out_mutant.ram_we),
      .o_ram_addr      (out_mutant.ram_addr),
      .o_ram_wdata     (out_mutant.ram_wdata),
      .o_ram_wmask     (out_mutant.ram_wmask),
      .i_ram_gnt       (i_ram_gnt),
      .i_ram_rdata     (i_ram_rdata),
      .o_feed_valid    (out_mutant.feed_valid),
      .o_feed_y        (out_mutant.feed_y),
      .o_feed_cls      (out_mutant.feed_cls),
      .o_feed_index    (out_mutant.feed_index),
      .i_feed_ready    (i_feed_ready),
      .i_level_done    (i_level_done),
      .o_cand_index    (out_mutant.cand_index),
      .i_cand_symbol   (i_cand_symbol),
      .i_cand_bit      (i_cand_bit),
      .o_cand_read     (out_mutant.cand_read),
      .o_lane_valid    (out_mutant.lane_valid),
      .o_lane_a        (out_mutant.lane_a),
      .o_lane_b        (out_mutant.lane_b),
      .o_lane_last     (out_mutant.lane_last),
      .i_lane_ready    (i_lane_ready),
      .i_refresh       (i_refresh),
      .i_refresh_valid (i_refresh_valid),
      .o_fsm_err       (out_mutant.fsm_err)
  );

  // Reset in the first cycle, free afterwards
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;

  // Both copies give the same outputs in every cycle after the first reset
  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (!init_r) assert (out_design == out_mutant);
  end

  // Hold every other register equal for the induction. The mutated flag may differ only
  // outside the feed state (bit 3 of the one-hot state) with an empty feed register, where
  // nothing reads it, and the start of a feed clears it in both copies.
  always_comb begin
    if (!init_r) begin
      assert (u_design.fsm_r == u_mutant.fsm_r);
      assert (u_design.u_rs_enc.codeword_r == u_mutant.u_rs_enc.codeword_r);
      assert (u_design.u_binary_enc.codeword_r == u_mutant.u_binary_enc.codeword_r);
      assert (u_design.word_count_r == u_mutant.word_count_r);
      assert (u_design.encode_step_r == u_mutant.encode_step_r);
      assert (u_design.block_r == u_mutant.block_r);
      assert (u_design.pass_r == u_mutant.pass_r);
      assert (u_design.read_step_r == u_mutant.read_step_r);
      assert (u_design.reads_done_r == u_mutant.reads_done_r);
      assert (u_design.return_valid_r == u_mutant.return_valid_r);
      assert (u_design.return_step_r == u_mutant.return_step_r);
      assert (u_design.return_block_r == u_mutant.return_block_r);
      assert (u_design.return_pass_r == u_mutant.return_pass_r);
      assert (u_design.y_r == u_mutant.y_r);
      assert (u_design.feed_y_r == u_mutant.feed_y_r);
      assert (u_design.feed_cls_r == u_mutant.feed_cls_r);
      assert (u_design.feed_index_r == u_mutant.feed_index_r);
      assert (u_design.feed_block_r == u_mutant.feed_block_r);
      assert (u_design.feed_pass_r == u_mutant.feed_pass_r);
      assert (u_design.feed_full_r == u_mutant.feed_full_r);
      assert (u_design.feed_valid_r == u_mutant.feed_valid_r);
      assert (u_design.skid_offset_r == u_mutant.skid_offset_r);
      assert (u_design.skid_symbol_r == u_mutant.skid_symbol_r);
      assert (u_design.skid_bit_r == u_mutant.skid_bit_r);
      assert (u_design.skid_wr_r == u_mutant.skid_wr_r);
      assert (u_design.skid_rd_r == u_mutant.skid_rd_r);
      assert (u_design.skid_count_r == u_mutant.skid_count_r);
      assert (u_design.lane_a_r == u_mutant.lane_a_r);
      assert (u_design.lane_b_r == u_mutant.lane_b_r);
      assert (u_design.lane_valid_r == u_mutant.lane_valid_r);
      assert (u_design.lane_last_r == u_mutant.lane_last_r);
      assert (u_design.load_block_r == u_mutant.load_block_r);
      assert ((u_design.level_seen_r == u_mutant.level_seen_r) ||
              (!u_design.fsm_r[3] && !u_design.feed_full_r));
    end
  end

endmodule
