// PUF off-time proof

module puf_off_time_harness
  import igp_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input config_t                  i_cfg,
    input logic                     i_clear,
    input logic                     i_start,
    input logic                     i_store,
    input logic                     i_word_ready,
    input logic    [PUF_WORD_W-1:0] i_mask,
    input logic                     i_ram_gnt,
    input logic    [PUF_WORD_W-1:0] i_puf_rdata,
    input logic                     i_puf_pwr_ack
);

  localparam int unsigned OFF_W = $bits(i_cfg.pwr_off);

  logic pwr_req;

  igp_puf_seq u_seq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_clear       (i_clear),
      .i_start       (i_start),
      .i_store       (i_store),
      .o_busy        (),
      .o_clk_req     (),
      .o_done        (),
      .o_status      (),
      .o_word_valid  (),
      .o_word_index  (),
      .o_word_a      (),
      .o_word_b      (),
      .i_word_ready  (i_word_ready),
      .o_mask_next   (),
      .i_mask        (i_mask),
      .o_ram_req     (),
      .o_ram_we      (),
      .o_ram_addr    (),
      .o_ram_wdata   (),
      .o_ram_wmask   (),
      .i_ram_gnt     (i_ram_gnt),
      .o_puf_cs      (),
      .o_puf_we      (),
      .o_puf_addr    (),
      .o_puf_wdata   (),
      .i_puf_rdata   (i_puf_rdata),
      .o_puf_pwr_req (pwr_req),
      .i_puf_pwr_ack (i_puf_pwr_ack),
      .o_recov_power (),
      .o_recov_health(),
      .o_fsm_err     ()
  );

  // Reset in the first cycle, free afterwards
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // Synchronize the acknowledge with two flops of the harness's own
  logic ack_meta_r;
  logic ack_sync_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_meta_r <= 1'b0;
      ack_sync_r <= 1'b0;
    end else begin
      ack_meta_r <= i_puf_pwr_ack;
      ack_sync_r <= ack_meta_r;
    end
  end

  // Count the cycles in a row with the synchronized acknowledge and the request low.
  // The extra bit saturates the count above every PWR_OFF value.
  logic [OFF_W:0] off_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || ack_sync_r || pwr_req) begin
      off_count_r <= '0;
    end else if (!off_count_r[OFF_W]) begin
      off_count_r <= off_count_r + 1'b1;
    end
  end

  // Keep the request and the limit of the cycle before
  logic pwr_req_r;
  logic [OFF_W-1:0] pwr_off_r;

  always_ff @(posedge i_clk) begin
    pwr_req_r <= pwr_req;
    pwr_off_r <= i_cfg.pwr_off;
  end

  // The request rises only after PWR_OFF such cycles, the first time after reset included
  a_off_time :
  assert property (@(posedge i_clk) init_r || pwr_req_r || !pwr_req ||
      (off_count_r >= {1'b0, pwr_off_r}));

  // Lemmas that close the induction: the state is one-hot, both synchronizers agree,
  // and the sequencer's own off count never runs ahead of the harness count
  a_state_onehot :
  assert property (@(posedge i_clk) init_r || ($countones(u_seq.fsm_r) == 1));

  a_sync_match :
  assert property (@(posedge i_clk) init_r || ((u_seq.u_ack_sync.meta_r == ack_meta_r) &&
      (u_seq.u_ack_sync.sync_r == ack_sync_r)));

  a_count_ahead :
  assert property (@(posedge i_clk) init_r || ({1'b0, u_seq.off_r} <= off_count_r));

  // Show rises after a power-down, after a drop by a clear and after a drop by reset,
  // and one at the exact limit
  logic risen_r;
  logic clear_drop_r = 1'b0;
  logic reset_drop_r = 1'b0;
  logic rise;

  assign rise = pwr_req && !pwr_req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      risen_r <= 1'b0;
    end else if (rise) begin
      risen_r <= 1'b1;
    end
    if (rise) begin
      clear_drop_r <= 1'b0;
      reset_drop_r <= 1'b0;
    end
    if (i_rst_n && i_clear && pwr_req) begin
      clear_drop_r <= 1'b1;
    end
    if (!init_r && !i_rst_n && pwr_req) begin
      reset_drop_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!init_r && i_rst_n) begin
      c_second_rise : cover (risen_r && rise && (pwr_off_r > OFF_W'(2)));
      c_rise_after_clear : cover (clear_drop_r && rise && (pwr_off_r > OFF_W'(2)));
      c_rise_after_reset : cover (reset_drop_r && rise && (pwr_off_r > OFF_W'(2)));
      c_rise_at_limit :
      cover (rise && (off_count_r == {1'b0, pwr_off_r} + 1'b1) && (pwr_off_r > OFF_W'(2)));
    end
  end

endmodule
