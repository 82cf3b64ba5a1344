// Decoder pair in delayed lockstep

module igp_dec_pair
  import igp_pkg::*;
#(
    parameter int unsigned M = RM_M,
    parameter int unsigned BUTTERFLIES = 8,
    parameter int unsigned VALUE_W = FHT_VALUE_W,
    parameter int unsigned MARGIN_BITS = MARGIN_W,
    parameter int unsigned FIELD_W = GF_M,
    parameter int unsigned POLY = GF_POLY,
    parameter int unsigned N = RS_N,
    parameter int unsigned T = RS_T,
    parameter int unsigned TRIALS = GMD_TRIALS,
    parameter int unsigned ERASE_STEP = GMD_ERASE_STEP,
    parameter int unsigned INDEX_W = SYM_INDEX_W,
    parameter int unsigned FEED_INDEX_BITS = FEED_INDEX_W,
    parameter int unsigned DELAY = PAIR_DELAY
) (
    input  logic                      i_rm_clk,
    input  logic                      i_gmd_clk,
    input  logic                      i_flag_clk,
    input  logic                      i_rst_n,
    input  logic                      i_clear,
    input  logic                          i_feed_valid,
    input  logic [            (1<<M)-1:0] i_feed_y,
    input  logic [    CLASS_W*(1<<M)-1:0] i_feed_cls,
    input  logic [   FEED_INDEX_BITS-1:0] i_feed_index,
    output logic                          o_feed_ready,
    input  logic                          i_gmd_start,
    input  logic [           INDEX_W-1:0] i_cand_index,
    input  logic                          i_cand_read,
    output logic [           FIELD_W-1:0] o_cand_symbol,
    output logic                          o_cand_bit,
    output logic                          o_rm_busy,
    output logic                          o_gmd_busy,
    output logic                          o_pass_done,
    output logic                          o_level_done,
    output logic                          o_gmd_done,
    output logic                          o_gmd_fail,
    output logic [  GC_LEVELS*TRIALS-1:0] o_trial_pass,
    output logic                          o_rm_clk_req,
    output logic                          o_gmd_clk_req,
    output logic                          o_lockstep_err,
    output logic                          o_rm_fsm_err,
    output logic                          o_gmd_fsm_err
);

  localparam int unsigned POINTS = 1 << M;
  localparam int unsigned CLS_W = CLASS_W * POINTS;
  localparam int unsigned PASS_W = GC_LEVELS * TRIALS;
  localparam int unsigned LAST = DELAY - 1;
  localparam int unsigned RM_OUT_W = 4 + M + MARGIN_BITS;
  localparam int unsigned GMD_OUT_W = 4 + PASS_W + FIELD_W + 1;
  localparam logic [FEED_INDEX_BITS-1:0] LEVEL2_FIRST = FEED_INDEX_BITS'(N);
  localparam logic [FEED_INDEX_BITS-1:0] LEVEL1_LAST = FEED_INDEX_BITS'(N - 1);

  // A cleared RM decoder is idle and ready with a zero symbol and margin, and a
  // cleared GMD sequencer reads zero at every index.
  localparam logic [RM_OUT_W-1:0] RM_OUT_CLEAR = {1'b1, (RM_OUT_W - 1)'(0)};
  localparam logic [GMD_OUT_W-1:0] GMD_OUT_CLEAR = '0;

  if (DELAY < 1) begin : g_bad_delay
    $error("The pair needs at least one delay stage");
  end

  if (FIELD_W > M) begin : g_bad_field
    $error("The GF field is wider than the RM symbol");
  end

  if ((1 << FEED_INDEX_BITS) < GC_LEVELS * N) begin : g_bad_feed_index
    $error("The feed index cannot count the blocks of both passes");
  end

  // Name the outputs of both copies
  logic                   rm_busy_a;
  logic                   feed_ready_a;
  logic                   sym_valid_a;
  logic [          M-1:0] sym_a;
  logic [MARGIN_BITS-1:0] margin_a;
  logic                   rm_fsm_err_a;
  logic                   gmd_busy_a;
  logic                   level_done_a;
  logic                   gmd_done_a;
  logic                   gmd_fail_a;
  logic [     PASS_W-1:0] trial_pass_a;
  logic [    FIELD_W-1:0] cand_symbol_a;
  logic                   cand_bit_a;
  logic                   gmd_fsm_err_a;

  logic                   rm_busy_b;
  logic                   feed_ready_b;
  logic                   sym_valid_b;
  logic [          M-1:0] sym_b;
  logic [MARGIN_BITS-1:0] margin_b;
  logic                   rm_fsm_err_b;
  logic                   gmd_busy_b;
  logic                   level_done_b;
  logic                   gmd_done_b;
  logic                   gmd_fail_b;
  logic [     PASS_W-1:0] trial_pass_b;
  logic [    FIELD_W-1:0] cand_symbol_b;
  logic                   cand_bit_b;
  logic                   gmd_fsm_err_b;

  // Take the level of each block from its feed index, and hold it between transfers, so
  // that the RM decoder sees one level while a block is in flight. The encoder already
  // shows the first level-2 index while the last level-1 block is still decoded.
  logic accept_a;
  logic index_level2_a;
  logic rm_level_a;
  (* keep *) logic level_a_r;
  logic level_a_nxt;

  assign accept_a = i_feed_valid && feed_ready_a;
  assign index_level2_a = (i_feed_index >= LEVEL2_FIRST);
  assign rm_level_a = accept_a ? index_level2_a : level_a_r;

  always_comb begin
    level_a_nxt = rm_level_a;
    if (i_clear) level_a_nxt = 1'b0;
  end

  always_ff @(posedge i_rm_clk) begin
    if (!i_rst_n) begin
      level_a_r <= 1'b0;
    end else begin
      level_a_r <= level_a_nxt;
    end
  end

  // Widen copy A's decoded level-1 symbol of the block to the RM symbol
  logic [M-1:0] feed_sym_a;

  always_comb begin
    feed_sym_a = '0;
    feed_sym_a[FIELD_W-1:0] = cand_symbol_a;
  end

  // Run copy A on the pair inputs, with its own decoded level-1 symbol of the block
  (* keep_hierarchy *)
  igp_rm_dec #(
      .M          (M),
      .BUTTERFLIES(BUTTERFLIES),
      .VALUE_W    (VALUE_W),
      .MARGIN_BITS(MARGIN_BITS)
  ) u_rm_a (
      .i_clk       (i_rm_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_clear),
      .i_level     (rm_level_a),
      .o_busy      (rm_busy_a),
      .i_feed_valid(i_feed_valid),
      .i_feed_y    (i_feed_y),
      .i_feed_cls  (i_feed_cls),
      .i_feed_sym  (feed_sym_a),
      .o_feed_ready(feed_ready_a),
      .o_sym_valid (sym_valid_a),
      .o_sym       (sym_a),
      .o_margin    (margin_a),
      .o_fsm_err   (rm_fsm_err_a)
  );

  (* keep_hierarchy *)
  igp_gmd #(
      .M          (FIELD_W),
      .POLY       (POLY),
      .N          (N),
      .T          (T),
      .TRIALS     (TRIALS),
      .ERASE_STEP (ERASE_STEP),
      .MARGIN_BITS(MARGIN_BITS),
      .INDEX_W    (INDEX_W)
  ) u_gmd_a (
      .i_clk        (i_gmd_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_start      (i_gmd_start),
      .o_busy       (gmd_busy_a),
      .i_sym_valid  (sym_valid_a),
      .i_sym        (sym_a[FIELD_W-1:0]),
      .i_margin     (margin_a),
      .o_level_done (level_done_a),
      .o_done       (gmd_done_a),
      .o_fail       (gmd_fail_a),
      .o_trial_pass (trial_pass_a),
      .i_cand_index (i_cand_index),
      .o_cand_symbol(cand_symbol_a),
      .o_cand_bit   (cand_bit_a),
      .o_fsm_err    (gmd_fsm_err_a)
  );

  // Delay the feed for copy B
  (* keep *) logic [DELAY-1:0]                      feed_valid_d_r;
  (* keep *) logic [DELAY-1:0][         POINTS-1:0] feed_y_d_r;
  (* keep *) logic [DELAY-1:0][          CLS_W-1:0] feed_cls_d_r;
  (* keep *) logic [DELAY-1:0][FEED_INDEX_BITS-1:0] feed_index_d_r;
  logic [DELAY-1:0]                      feed_valid_d_nxt;
  logic [DELAY-1:0][         POINTS-1:0] feed_y_d_nxt;
  logic [DELAY-1:0][          CLS_W-1:0] feed_cls_d_nxt;
  logic [DELAY-1:0][FEED_INDEX_BITS-1:0] feed_index_d_nxt;

  always_comb begin
    feed_valid_d_nxt[0] = i_feed_valid;
    feed_y_d_nxt[0]     = i_feed_y;
    feed_cls_d_nxt[0]   = i_feed_cls;
    feed_index_d_nxt[0] = i_feed_index;
    for (int unsigned stage = 1; stage < DELAY; stage++) begin
      feed_valid_d_nxt[stage] = feed_valid_d_r[stage-1];
      feed_y_d_nxt[stage]     = feed_y_d_r[stage-1];
      feed_cls_d_nxt[stage]   = feed_cls_d_r[stage-1];
      feed_index_d_nxt[stage] = feed_index_d_r[stage-1];
    end
    if (i_clear) begin
      feed_valid_d_nxt = '0;
      feed_y_d_nxt     = '0;
      feed_cls_d_nxt   = '0;
      feed_index_d_nxt = '0;
    end
  end

  always_ff @(posedge i_rm_clk) begin
    if (!i_rst_n) begin
      feed_valid_d_r <= '0;
      feed_y_d_r     <= '0;
      feed_cls_d_r   <= '0;
      feed_index_d_r <= '0;
    end else begin
      feed_valid_d_r <= feed_valid_d_nxt;
      feed_y_d_r     <= feed_y_d_nxt;
      feed_cls_d_r   <= feed_cls_d_nxt;
      feed_index_d_r <= feed_index_d_nxt;
    end
  end

  // Delay the start and the candidate reads for copy B
  (* keep *) logic [DELAY-1:0]              start_d_r;
  (* keep *) logic [DELAY-1:0][INDEX_W-1:0] cand_index_d_r;
  (* keep *) logic [DELAY-1:0]              cand_read_d_r;
  logic [DELAY-1:0]              start_d_nxt;
  logic [DELAY-1:0][INDEX_W-1:0] cand_index_d_nxt;
  logic [DELAY-1:0]              cand_read_d_nxt;

  always_comb begin
    start_d_nxt[0]      = i_gmd_start;
    cand_index_d_nxt[0] = i_cand_index;
    cand_read_d_nxt[0]  = i_cand_read;
    for (int unsigned stage = 1; stage < DELAY; stage++) begin
      start_d_nxt[stage]      = start_d_r[stage-1];
      cand_index_d_nxt[stage] = cand_index_d_r[stage-1];
      cand_read_d_nxt[stage]  = cand_read_d_r[stage-1];
    end
    if (i_clear) begin
      start_d_nxt      = '0;
      cand_index_d_nxt = '0;
      cand_read_d_nxt  = '0;
    end
  end

  always_ff @(posedge i_gmd_clk) begin
    if (!i_rst_n) begin
      start_d_r      <= '0;
      cand_index_d_r <= '0;
      cand_read_d_r  <= '0;
    end else begin
      start_d_r      <= start_d_nxt;
      cand_index_d_r <= cand_index_d_nxt;
      cand_read_d_r  <= cand_read_d_nxt;
    end
  end

  // Take copy B's level from its own delayed index in the same way
  logic accept_b;
  logic index_level2_b;
  logic rm_level_b;
  (* keep *) logic level_b_r;
  logic level_b_nxt;

  assign accept_b = feed_valid_d_r[LAST] && feed_ready_b;
  assign index_level2_b = (feed_index_d_r[LAST] >= LEVEL2_FIRST);
  assign rm_level_b = accept_b ? index_level2_b : level_b_r;

  always_comb begin
    level_b_nxt = rm_level_b;
    if (i_clear) level_b_nxt = 1'b0;
  end

  always_ff @(posedge i_rm_clk) begin
    if (!i_rst_n) begin
      level_b_r <= 1'b0;
    end else begin
      level_b_r <= level_b_nxt;
    end
  end

  logic [M-1:0] feed_sym_b;

  always_comb begin
    feed_sym_b = '0;
    feed_sym_b[FIELD_W-1:0] = cand_symbol_b;
  end

  // Run copy B on the delayed inputs and its own decoded word only
  (* keep_hierarchy *)
  igp_rm_dec #(
      .M          (M),
      .BUTTERFLIES(BUTTERFLIES),
      .VALUE_W    (VALUE_W),
      .MARGIN_BITS(MARGIN_BITS)
  ) u_rm_b (
      .i_clk       (i_rm_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_clear),
      .i_level     (rm_level_b),
      .o_busy      (rm_busy_b),
      .i_feed_valid(feed_valid_d_r[LAST]),
      .i_feed_y    (feed_y_d_r[LAST]),
      .i_feed_cls  (feed_cls_d_r[LAST]),
      .i_feed_sym  (feed_sym_b),
      .o_feed_ready(feed_ready_b),
      .o_sym_valid (sym_valid_b),
      .o_sym       (sym_b),
      .o_margin    (margin_b),
      .o_fsm_err   (rm_fsm_err_b)
  );

  (* keep_hierarchy *)
  igp_gmd #(
      .M          (FIELD_W),
      .POLY       (POLY),
      .N          (N),
      .T          (T),
      .TRIALS     (TRIALS),
      .ERASE_STEP (ERASE_STEP),
      .MARGIN_BITS(MARGIN_BITS),
      .INDEX_W    (INDEX_W)
  ) u_gmd_b (
      .i_clk        (i_gmd_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_start      (start_d_r[LAST]),
      .o_busy       (gmd_busy_b),
      .i_sym_valid  (sym_valid_b),
      .i_sym        (sym_b[FIELD_W-1:0]),
      .i_margin     (margin_b),
      .o_level_done (level_done_b),
      .o_done       (gmd_done_b),
      .o_fail       (gmd_fail_b),
      .o_trial_pass (trial_pass_b),
      .i_cand_index (cand_index_d_r[LAST]),
      .o_cand_symbol(cand_symbol_b),
      .o_cand_bit   (cand_bit_b),
      .o_fsm_err    (gmd_fsm_err_b)
  );

  // Check the feed index in each copy
  logic index_error_a;
  logic index_error_b;

  igp_feed_check #(
      .INDEX_W(FEED_INDEX_BITS)
  ) u_check_a (
      .i_clk       (i_rm_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_clear),
      .i_feed_valid(i_feed_valid),
      .i_feed_ready(feed_ready_a),
      .i_feed_index(i_feed_index),
      .o_error     (index_error_a)
  );

  igp_feed_check #(
      .INDEX_W(FEED_INDEX_BITS)
  ) u_check_b (
      .i_clk       (i_rm_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_clear),
      .i_feed_valid(feed_valid_d_r[LAST]),
      .i_feed_ready(feed_ready_b),
      .i_feed_index(feed_index_d_r[LAST]),
      .o_error     (index_error_b)
  );

  // Mark each copy's last level-1 transfer with a pulse, which the compare covers
  logic pass_a_r;
  logic pass_a_nxt;
  logic pass_b_r;
  logic pass_b_nxt;

  assign pass_a_nxt = accept_a && (i_feed_index == LEVEL1_LAST) && !i_clear;
  assign pass_b_nxt = accept_b && (feed_index_d_r[LAST] == LEVEL1_LAST) && !i_clear;

  always_ff @(posedge i_rm_clk) begin
    if (!i_rst_n) begin
      pass_a_r <= 1'b0;
      pass_b_r <= 1'b0;
    end else begin
      pass_a_r <= pass_a_nxt;
      pass_b_r <= pass_b_nxt;
    end
  end

  // Delay copy A outputs for the compare
  logic [ RM_OUT_W-1:0] rm_out_a;
  logic [ RM_OUT_W-1:0] rm_out_b;
  logic [GMD_OUT_W-1:0] gmd_out_a;
  logic [GMD_OUT_W-1:0] gmd_out_b;

  assign rm_out_a  = {feed_ready_a, rm_busy_a, sym_valid_a, pass_a_r, sym_a, margin_a};
  assign rm_out_b  = {feed_ready_b, rm_busy_b, sym_valid_b, pass_b_r, sym_b, margin_b};
  assign gmd_out_a = {
    gmd_busy_a, level_done_a, gmd_done_a, gmd_fail_a, trial_pass_a, cand_symbol_a, cand_bit_a
  };
  assign gmd_out_b = {
    gmd_busy_b, level_done_b, gmd_done_b, gmd_fail_b, trial_pass_b, cand_symbol_b, cand_bit_b
  };

  (* keep *) logic [DELAY-1:0][ RM_OUT_W-1:0] rm_out_d_r;
  (* keep *) logic [DELAY-1:0][GMD_OUT_W-1:0] gmd_out_d_r;
  logic [DELAY-1:0][ RM_OUT_W-1:0] rm_out_d_nxt;
  logic [DELAY-1:0][GMD_OUT_W-1:0] gmd_out_d_nxt;

  always_comb begin
    rm_out_d_nxt[0]  = rm_out_a;
    gmd_out_d_nxt[0] = gmd_out_a;
    for (int unsigned stage = 1; stage < DELAY; stage++) begin
      rm_out_d_nxt[stage]  = rm_out_d_r[stage-1];
      gmd_out_d_nxt[stage] = gmd_out_d_r[stage-1];
    end
    if (i_clear) begin
      rm_out_d_nxt  = {DELAY{RM_OUT_CLEAR}};
      gmd_out_d_nxt = {DELAY{GMD_OUT_CLEAR}};
    end
  end

  always_ff @(posedge i_rm_clk) begin
    if (!i_rst_n) begin
      rm_out_d_r <= {DELAY{RM_OUT_CLEAR}};
    end else begin
      rm_out_d_r <= rm_out_d_nxt;
    end
  end

  always_ff @(posedge i_gmd_clk) begin
    if (!i_rst_n) begin
      gmd_out_d_r <= {DELAY{GMD_OUT_CLEAR}};
    end else begin
      gmd_out_d_r <= gmd_out_d_nxt;
    end
  end

  // Keep each gate open until the compare has taken copy A's last busy or done cycle.
  // In a working pair copy B is still busy then, but an upset that makes copy A busy
  // or done alone for a cycle must still reach the compare. Only control flags enter
  // the requests.
  (* keep *) logic [DELAY-1:0] rm_busy_d_r;
  (* keep *) logic [DELAY-1:0] gmd_busy_d_r;
  logic [DELAY-1:0] rm_busy_d_nxt;
  logic [DELAY-1:0] gmd_busy_d_nxt;

  always_comb begin
    rm_busy_d_nxt[0]  = rm_busy_a || pass_a_r;
    gmd_busy_d_nxt[0] = gmd_busy_a || level_done_a || gmd_done_a;
    for (int unsigned stage = 1; stage < DELAY; stage++) begin
      rm_busy_d_nxt[stage]  = rm_busy_d_r[stage-1];
      gmd_busy_d_nxt[stage] = gmd_busy_d_r[stage-1];
    end
    if (i_clear) begin
      rm_busy_d_nxt  = '0;
      gmd_busy_d_nxt = '0;
    end
  end

  always_ff @(posedge i_rm_clk) begin
    if (!i_rst_n) begin
      rm_busy_d_r <= '0;
    end else begin
      rm_busy_d_r <= rm_busy_d_nxt;
    end
  end

  always_ff @(posedge i_gmd_clk) begin
    if (!i_rst_n) begin
      gmd_busy_d_r <= '0;
    end else begin
      gmd_busy_d_r <= gmd_busy_d_nxt;
    end
  end

  // Compare registers with registers, so no clock is needed while the gates are shut
  logic outputs_differ;

  assign outputs_differ = (rm_out_d_r[LAST] != rm_out_b) || (gmd_out_d_r[LAST] != gmd_out_b);

  // Hold the lockstep flag on the ungated clock
  logic [1:0] flag_q;
  logic [1:0] flag_nxt;

  always_comb begin
    flag_nxt = CODE_GOOD;
    if (outputs_differ || index_error_a || index_error_b || (flag_q != CODE_GOOD)) begin
      flag_nxt = CODE_BAD;
    end
  end

  igp_flop #(
      .WIDTH      (2),
      .RESET_VALUE(CODE_GOOD)
  ) u_flag (
      .i_clk  (i_flag_clk),
      .i_rst_n(i_rst_n),
      .i_d    (flag_nxt),
      .o_q    (flag_q)
  );

  assign o_lockstep_err = (flag_q != CODE_GOOD);

  // Request the clocks
  assign o_rm_clk_req = rm_busy_a || rm_busy_b || pass_a_r || pass_b_r || (|rm_busy_d_r) ||
      (|feed_valid_d_r);
  assign o_gmd_clk_req = gmd_busy_a || gmd_busy_b || (|gmd_busy_d_r) || level_done_a ||
      gmd_done_a || sym_valid_a || sym_valid_b || (|start_d_r) || (|cand_read_d_r);

  // Drive the block from copy A
  assign o_feed_ready = feed_ready_a;
  assign o_rm_busy = rm_busy_a;
  assign o_gmd_busy = gmd_busy_a;
  assign o_pass_done = pass_a_r;
  assign o_level_done = level_done_a;
  assign o_gmd_done = gmd_done_a;
  assign o_gmd_fail = gmd_fail_a;
  assign o_trial_pass = trial_pass_a;
  assign o_cand_symbol = cand_symbol_a;
  assign o_cand_bit = cand_bit_a;
  assign o_rm_fsm_err = rm_fsm_err_a || rm_fsm_err_b;
  assign o_gmd_fsm_err = gmd_fsm_err_a || gmd_fsm_err_b;

  // Check the flag, the clears and the clock requests, each in one expression for formal tools
  a_flag_sticky :
  assert property (@(posedge i_flag_clk) disable iff (!i_rst_n)
      (flag_q == CODE_GOOD) || (flag_nxt == CODE_BAD));

  a_flag_reset_only :
  assert property (@(posedge i_flag_clk) disable iff (!i_rst_n) !$past(
      flag_q != CODE_GOOD
  ) || !$past(
      i_rst_n
  ) || (flag_q != CODE_GOOD));

  a_flag_on_difference :
  assert property (@(posedge i_flag_clk) disable iff (!i_rst_n) !$past(
      outputs_differ || index_error_a || index_error_b
  ) || !$past(
      i_rst_n
  ) || (flag_q == CODE_BAD));

  a_rm_clear :
  assert property (@(posedge i_rm_clk) disable iff (!i_rst_n)
      !i_clear || ((feed_valid_d_nxt == '0) && (feed_y_d_nxt == '0) && (feed_cls_d_nxt == '0) &&
      (feed_index_d_nxt == '0) && (rm_out_d_nxt == {DELAY{RM_OUT_CLEAR}}) &&
      (rm_busy_d_nxt == '0) && !level_a_nxt && !level_b_nxt && !pass_a_nxt && !pass_b_nxt));

  a_rm_req_pass :
  assert property (@(posedge i_flag_clk) disable iff (!i_rst_n) !(pass_a_r || pass_b_r) || o_rm_clk_req);

  a_gmd_clear :
  assert property (@(posedge i_gmd_clk) disable iff (!i_rst_n)
      !i_clear || ((start_d_nxt == '0) && (cand_index_d_nxt == '0) && (cand_read_d_nxt == '0) &&
      (gmd_out_d_nxt == {DELAY{GMD_OUT_CLEAR}}) && (gmd_busy_d_nxt == '0)));

  a_rm_req_feed :
  assert property (@(posedge i_flag_clk) disable iff (!i_rst_n) !(|feed_valid_d_r) || o_rm_clk_req);

  a_gmd_req_start :
  assert property (@(posedge i_flag_clk) disable iff (!i_rst_n) !(|start_d_r) || o_gmd_clk_req);

  a_gmd_req_read :
  assert property (@(posedge i_flag_clk) disable iff (!i_rst_n) !(|cand_read_d_r) || o_gmd_clk_req);

  a_rm_req_busy :
  assert property (@(posedge i_flag_clk) disable iff (!i_rst_n) !(|rm_busy_d_r) || o_rm_clk_req);

  a_gmd_req_busy :
  assert property (@(posedge i_flag_clk) disable iff (!i_rst_n) !(|gmd_busy_d_r) || o_gmd_clk_req);

  a_gmd_req_symbol :
  assert property (@(posedge i_flag_clk) disable iff (!i_rst_n)
      !(sym_valid_a || sym_valid_b) || o_gmd_clk_req);

  // A done of copy A outside its schedule is compared without waiting for a wake term
  a_gmd_req_done :
  assert property (@(posedge i_flag_clk) disable iff (!i_rst_n)
      !(level_done_a || gmd_done_a) || o_gmd_clk_req);

`ifndef SYNTHESIS
  // Count the edges of each side since the last clear, up to DELAY
  localparam int unsigned SETTLE_W = $clog2(DELAY + 1);

  logic [SETTLE_W-1:0] rm_settled_r;
  logic [SETTLE_W-1:0] gmd_settled_r;

  always_ff @(posedge i_rm_clk) begin
    if (!i_rst_n || i_clear) begin
      rm_settled_r <= '0;
    end else if (rm_settled_r != SETTLE_W'(DELAY)) begin
      rm_settled_r <= rm_settled_r + 1'b1;
    end
  end

  always_ff @(posedge i_gmd_clk) begin
    if (!i_rst_n || i_clear) begin
      gmd_settled_r <= '0;
    end else if (gmd_settled_r != SETTLE_W'(DELAY)) begin
      gmd_settled_r <= gmd_settled_r + 1'b1;
    end
  end

  // Copy B sees the inputs of copy A DELAY edges of its own clock later
  a_copy_b_feed :
  assert property (@(posedge i_rm_clk) disable iff (!i_rst_n)
      (rm_settled_r == SETTLE_W'(DELAY)) |->
      (feed_valid_d_r[LAST] == $past(
      i_feed_valid, DELAY
  )) && (feed_y_d_r[LAST] == $past(
      i_feed_y, DELAY
  )) && (feed_cls_d_r[LAST] == $past(
      i_feed_cls, DELAY
  )) && (feed_index_d_r[LAST] == $past(
      i_feed_index, DELAY
  )));

  a_copy_b_gmd :
  assert property (@(posedge i_gmd_clk) disable iff (!i_rst_n)
      (gmd_settled_r == SETTLE_W'(DELAY)) |->
      (start_d_r[LAST] == $past(
      i_gmd_start, DELAY
  )) && (cand_index_d_r[LAST] == $past(
      i_cand_index, DELAY
  )));

  // The compare pipe carries copy A outputs DELAY edges later
  a_rm_out_delay :
  assert property (@(posedge i_rm_clk) disable iff (!i_rst_n)
      (rm_settled_r == SETTLE_W'(DELAY)) |-> (rm_out_d_r[LAST] == $past(
      rm_out_a, DELAY
  )));

  a_gmd_out_delay :
  assert property (@(posedge i_gmd_clk) disable iff (!i_rst_n)
      (gmd_settled_r == SETTLE_W'(DELAY)) |-> (gmd_out_d_r[LAST] == $past(
      gmd_out_a, DELAY
  )));
`endif

endmodule
