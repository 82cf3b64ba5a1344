// RM(1,M) soft decoder

module igp_rm_dec
  import igp_pkg::*;
#(
    parameter int unsigned M = RM_M,
    parameter int unsigned BUTTERFLIES = 8,
    parameter int unsigned VALUE_W = FHT_VALUE_W,
    parameter int unsigned MARGIN_BITS = MARGIN_W
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_clear,
    input  logic                   i_level,
    output logic                   o_busy,
    input  logic                   i_feed_valid,
    input  logic [     (1<<M)-1:0] i_feed_y,
    input  logic [   2*(1<<M)-1:0] i_feed_cls,
    input  logic [          M-1:0] i_feed_sym,
    output logic                   o_feed_ready,
    output logic                   o_sym_valid,
    output logic [          M-1:0] o_sym,
    output logic [MARGIN_BITS-1:0] o_margin,
    output logic                   o_fsm_err
);

  localparam int unsigned POINTS = 1 << M;
  localparam int unsigned HALF = POINTS / 2;
  localparam int unsigned READS = 2 * BUTTERFLIES;
  localparam int unsigned ROWS = POINTS / READS;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned STAGE_W = $clog2(M);
  localparam int unsigned WAIT_CYCLES = (M - 1) * ROWS;
  localparam int unsigned WAIT_W = (WAIT_CYCLES > 1) ? $clog2(WAIT_CYCLES) : 1;
  localparam int unsigned STATE_W = 6;
  // A stage-0 operand is a signed class weight of at most 7
  localparam int unsigned TERM_W = 4;
  localparam int unsigned TREE_LEVELS = $clog2(READS);
  localparam int unsigned PARTIAL_W = TERM_W + TREE_LEVELS;

  // Control states, one-hot
  typedef enum logic [STATE_W-1:0] {
    S_IDLE     = 6'b000001,
    S_WAIT     = 6'b000010,
    S_LOAD     = 6'b000100,
    S_RUN      = 6'b001000,
    S_RUN_WAIT = 6'b010000,
    S_CORR     = 6'b100000
  } state_e;

  typedef logic [VALUE_W-1:0] value_t;

  state_e state_r;
  state_e state_nxt;
  logic [STATE_W-1:0] state_q;

  logic [ROW_W-1:0] row_r;
  logic [ROW_W-1:0] row_nxt;
  logic [STAGE_W-1:0] stage_r;
  logic [STAGE_W-1:0] stage_nxt;
  logic [WAIT_W-1:0] wait_r;
  logic [WAIT_W-1:0] wait_nxt;
  logic level_r;
  logic level_nxt;

  logic feed_accept;
  logic fht_active;
  logic corr_active;
  logic waiting;
  logic row_last;
  logic stage_last;
  logic engine_last;
  logic wait_last;

  // Decode the state
  assign fht_active = (state_r == S_LOAD) || (state_r == S_RUN) || (state_r == S_RUN_WAIT);
  assign corr_active = (state_r == S_CORR);
  assign waiting = (state_r == S_WAIT) || (state_r == S_RUN_WAIT);
  assign row_last = (row_r == ROW_W'(ROWS - 1));
  assign stage_last = (stage_r == STAGE_W'(M - 1));
  assign engine_last = row_last && stage_last;
  assign wait_last = (wait_r == WAIT_W'(WAIT_CYCLES - 1));

  // The feed buffer is free once its last row is read
  assign o_feed_ready = (state_r == S_IDLE) || (state_r == S_RUN) ||
      ((state_r == S_LOAD) && row_last) || (corr_active && row_last);
  assign feed_accept = i_feed_valid && o_feed_ready;

  // Sequence the blocks. A level-1 block always waits WAIT_CYCLES in the feed buffer
  // before stage 0, the time a block accepted behind another needs, so its result
  // leaves a fixed number of cycles after acceptance whatever ran before it. A level-2
  // block is only accepted when the correlator is free in the next cycle.
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      S_IDLE: begin
        if (feed_accept) state_nxt = i_level ? S_CORR : S_WAIT;
      end
      S_WAIT: begin
        if (wait_last) state_nxt = S_LOAD;
      end
      S_LOAD: begin
        if (row_last) state_nxt = feed_accept ? S_RUN_WAIT : S_RUN;
      end
      S_RUN: begin
        if (engine_last) begin
          state_nxt = feed_accept ? S_WAIT : S_IDLE;
        end else if (feed_accept) begin
          state_nxt = S_RUN_WAIT;
        end
      end
      S_RUN_WAIT: begin
        if (engine_last) state_nxt = wait_last ? S_LOAD : S_WAIT;
      end
      S_CORR: begin
        if (row_last) state_nxt = feed_accept ? S_CORR : S_IDLE;
      end
      default: state_nxt = S_IDLE;
    endcase
    if (i_clear) state_nxt = S_IDLE;
  end

  igp_flop #(
      .WIDTH(STATE_W),
      .RESET_VALUE(S_IDLE)
  ) u_state_flop (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (state_nxt),
      .o_q    (state_q)
  );

  assign state_r   = state_e'(state_q);
  assign o_fsm_err = (state_q == '0) || ((state_q & (state_q - 1'b1)) != '0);

  // Step the row, stage and wait counters
  always_comb begin
    row_nxt   = row_r;
    stage_nxt = stage_r;
    wait_nxt  = wait_r;
    level_nxt = level_r;
    if (fht_active) begin
      row_nxt = row_last ? '0 : row_r + 1'b1;
      if (row_last) stage_nxt = stage_last ? '0 : stage_r + 1'b1;
    end
    if (corr_active) row_nxt = row_last ? '0 : row_r + 1'b1;
    if (waiting) wait_nxt = wait_last ? '0 : wait_r + 1'b1;
    if (feed_accept) level_nxt = i_level;
    if (i_clear) begin
      row_nxt   = '0;
      stage_nxt = '0;
      wait_nxt  = '0;
      level_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_r   <= '0;
      stage_r <= '0;
      wait_r  <= '0;
      level_r <= 1'b0;
    end else begin
      row_r   <= row_nxt;
      stage_r <= stage_nxt;
      wait_r  <= wait_nxt;
      level_r <= level_nxt;
    end
  end

  // Feed buffer. A level-1 block takes symbol zero, so its reads flip no bit.
  logic [  POINTS-1:0] feed_y_r;
  logic [  POINTS-1:0] feed_y_nxt;
  logic [2*POINTS-1:0] feed_cls_r;
  logic [2*POINTS-1:0] feed_cls_nxt;
  logic [       M-1:0] feed_sym_r;
  logic [       M-1:0] feed_sym_nxt;

  always_comb begin
    feed_y_nxt   = feed_y_r;
    feed_cls_nxt = feed_cls_r;
    feed_sym_nxt = feed_sym_r;
    if (i_clear) begin
      feed_y_nxt   = '0;
      feed_cls_nxt = '0;
      feed_sym_nxt = '0;
    end else if (feed_accept) begin
      feed_y_nxt   = i_feed_y;
      feed_cls_nxt = i_feed_cls;
      feed_sym_nxt = i_level ? i_feed_sym : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      feed_y_r   <= '0;
      feed_cls_r <= '0;
      feed_sym_r <= '0;
    end else begin
      feed_y_r   <= feed_y_nxt;
      feed_cls_r <= feed_cls_nxt;
      feed_sym_r <= feed_sym_nxt;
    end
  end

  // Linear codeword of the buffered symbol, bit k = parity(symbol AND k)
  logic [POINTS-1:0] flip;

  always_comb begin
    for (int unsigned point = 0; point < POINTS; point++) begin
      flip[point] = ^(feed_sym_r & M'(point));
    end
  end

  // Decode the next row and stage into registered one-hot selects
  logic [ROWS-1:0] feed_read_r;
  logic [ROWS-1:0] feed_read_nxt;
  logic [ROWS-1:0] ping_read_r;
  logic [ROWS-1:0] ping_read_nxt;
  logic [ROWS-1:0] pong_read_r;
  logic [ROWS-1:0] pong_read_nxt;
  logic [ROWS-1:0] ping_write_r;
  logic [ROWS-1:0] ping_write_nxt;
  logic [ROWS-1:0] pong_write_r;
  logic [ROWS-1:0] pong_write_nxt;
  logic fht_active_nxt;
  logic corr_active_nxt;
  logic stage_first_nxt;
  logic stage_last_nxt;

  // The selects come straight from flops because the read, butterfly and write fill the cycle
  always_comb begin
    fht_active_nxt  = (state_nxt == S_LOAD) || (state_nxt == S_RUN) || (state_nxt == S_RUN_WAIT);
    corr_active_nxt = (state_nxt == S_CORR);
    stage_first_nxt = (stage_nxt == '0);
    stage_last_nxt  = (stage_nxt == STAGE_W'(M - 1));
    for (int unsigned row = 0; row < ROWS; row++) begin
      automatic logic row_match = (row_nxt == ROW_W'(row));
      automatic logic fht_hit = fht_active_nxt && row_match;
      feed_read_nxt[row]  = (fht_hit || (corr_active_nxt && row_match)) && stage_first_nxt;
      ping_read_nxt[row]  = fht_hit && stage_nxt[0];
      pong_read_nxt[row]  = fht_hit && !stage_nxt[0] && !stage_first_nxt;
      ping_write_nxt[row] = fht_hit && !stage_nxt[0] && !stage_last_nxt;
      pong_write_nxt[row] = fht_hit && stage_nxt[0] && !stage_last_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      feed_read_r  <= '0;
      ping_read_r  <= '0;
      pong_read_r  <= '0;
      ping_write_r <= '0;
      pong_write_r <= '0;
    end else begin
      feed_read_r  <= feed_read_nxt;
      ping_read_r  <= ping_read_nxt;
      pong_read_r  <= pong_read_nxt;
      ping_write_r <= ping_write_nxt;
      pong_write_r <= pong_write_nxt;
    end
  end

  // Read two rows from the feed or the buffer the previous stage wrote
  value_t ping_r  [POINTS];
  value_t ping_nxt[POINTS];
  value_t pong_r  [POINTS];
  value_t pong_nxt[POINTS];
  value_t operand [ READS];

  always_comb begin
    for (int unsigned slot = 0; slot < READS; slot++) begin
      automatic logic y = 1'b0;
      automatic logic [CLASS_W-1:0] cls = '0;
      automatic value_t weight;
      operand[slot] = '0;
      for (int unsigned row = 0; row < ROWS; row++) begin
        automatic int unsigned point = row * READS + slot;
        if (feed_read_r[row]) begin
          y   = y | (feed_y_r[point] ^ flip[point]);
          cls = cls | feed_cls_r[CLASS_W*point+:CLASS_W];
        end
        if (ping_read_r[row]) operand[slot] = operand[slot] | ping_r[point];
        if (pong_read_r[row]) operand[slot] = operand[slot] | pong_r[point];
      end

      // Class 0 has weight 0, so an unselected feed adds nothing
      weight = VALUE_W'(CLASS_WEIGHT[cls]);
      operand[slot] = operand[slot] | (y ? -weight : weight);
    end
  end

  // Butterflies
  logic [BUTTERFLIES-1:0][VALUE_W-1:0] sum;
  logic [BUTTERFLIES-1:0][VALUE_W-1:0] difference;

  always_comb begin
    for (int unsigned pair = 0; pair < BUTTERFLIES; pair++) begin
      sum[pair] = operand[2*pair] + operand[2*pair+1];
      difference[pair] = operand[2*pair] - operand[2*pair+1];
    end
  end

  // Write sums to the lower half and differences to the upper half
  always_comb begin
    ping_nxt = ping_r;
    pong_nxt = pong_r;
    for (int unsigned row = 0; row < ROWS; row++) begin
      for (int unsigned pair = 0; pair < BUTTERFLIES; pair++) begin
        automatic int unsigned target = row * BUTTERFLIES + pair;
        if (ping_write_r[row]) begin
          ping_nxt[target] = sum[pair];
          ping_nxt[HALF+target] = difference[pair];
        end
        if (pong_write_r[row]) begin
          pong_nxt[target] = sum[pair];
          pong_nxt[HALF+target] = difference[pair];
        end
      end
    end
    if (i_clear) begin
      ping_nxt = '{default: '0};
      pong_nxt = '{default: '0};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ping_r <= '{default: '0};
      pong_r <= '{default: '0};
    end else begin
      ping_r <= ping_nxt;
      pong_r <= pong_nxt;
    end
  end

  // Rank the last stage
  logic track_busy;
  logic top_valid;
  logic [M-1:0] top_sym;
  logic [MARGIN_BITS-1:0] top_margin;

  igp_rm_top_two #(
      .M(M),
      .BUTTERFLIES(BUTTERFLIES),
      .VALUE_W(VALUE_W),
      .MARGIN_BITS(MARGIN_BITS),
      .ROW_W(ROW_W)
  ) u_top_two (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (i_clear),
      .i_valid (fht_active && stage_last),
      .i_first (row_r == '0),
      .i_last  (row_last),
      .i_row   (row_r),
      .i_low   (sum),
      .i_high  (difference),
      .o_busy  (track_busy),
      .o_valid (top_valid),
      .o_sym   (top_sym),
      .o_margin(top_margin)
  );

  // Sum each row of flipped operands
  logic [PARTIAL_W-1:0] tree[TREE_LEVELS+1][READS];

  always_comb begin
    for (int unsigned slot = 0; slot < READS; slot++) begin
      tree[0][slot] = PARTIAL_W'($signed(operand[slot][TERM_W-1:0]));
    end
    for (int unsigned level = 0; level < TREE_LEVELS; level++) begin
      for (int unsigned node = 0; node < READS; node++) begin
        tree[level+1][node] = '0;
        if (node < (READS >> (level + 1))) begin
          tree[level+1][node] = tree[level][2*node] + tree[level][2*node+1];
        end
      end
    end
  end

  // Register the row sum, accumulate the rows and form the level-2 bit and reliability
  logic [PARTIAL_W-1:0] partial_r;
  logic [PARTIAL_W-1:0] partial_nxt;
  logic [VALUE_W-1:0] partial_wide;
  logic [VALUE_W-1:0] acc_r;
  logic [VALUE_W-1:0] acc_nxt;
  logic corr_bit_r;
  logic corr_bit_nxt;
  logic [MARGIN_BITS-1:0] corr_mag_r;
  logic [MARGIN_BITS-1:0] corr_mag_nxt;
  logic part_valid_r;
  logic part_first_r;
  logic part_last_r;
  logic acc_done_r;
  logic corr_valid_r;

  // Sign-extend bit by bit, since the widths are equal at RM(1,4) and a cast would be idle
  always_comb begin
    for (int unsigned i = 0; i < VALUE_W; i++) begin
      partial_wide[i] = partial_r[(i<PARTIAL_W)?i : PARTIAL_W-1];
    end
  end

  always_comb begin
    partial_nxt = partial_r;
    acc_nxt = acc_r;
    corr_bit_nxt = corr_bit_r;
    corr_mag_nxt = corr_mag_r;
    if (corr_active) partial_nxt = tree[TREE_LEVELS][0];
    if (part_valid_r) begin
      acc_nxt = partial_wide;
      if (!part_first_r) acc_nxt = acc_r + partial_wide;
    end
    if (acc_done_r) begin
      corr_bit_nxt = acc_r[VALUE_W-1];
      corr_mag_nxt = acc_r[VALUE_W-1] ? MARGIN_BITS'(-acc_r) : MARGIN_BITS'(acc_r);
    end
    if (i_clear) begin
      partial_nxt = '0;
      acc_nxt = '0;
      corr_bit_nxt = 1'b0;
      corr_mag_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      partial_r  <= '0;
      acc_r      <= '0;
      corr_bit_r <= 1'b0;
      corr_mag_r <= '0;
    end else begin
      partial_r  <= partial_nxt;
      acc_r      <= acc_nxt;
      corr_bit_r <= corr_bit_nxt;
      corr_mag_r <= corr_mag_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      part_valid_r <= 1'b0;
      part_first_r <= 1'b0;
      part_last_r  <= 1'b0;
      acc_done_r   <= 1'b0;
      corr_valid_r <= 1'b0;
    end else begin
      part_valid_r <= corr_active;
      part_first_r <= corr_active && (row_r == '0);
      part_last_r  <= corr_active && row_last;
      acc_done_r   <= part_last_r;
      corr_valid_r <= acc_done_r;
    end
  end

  // Drive the result of the level in use
  assign o_sym_valid = top_valid || corr_valid_r;
  assign o_sym = level_r ? M'(corr_bit_r) : top_sym;
  assign o_margin = level_r ? corr_mag_r : top_margin;
  assign o_busy = (state_r != S_IDLE) || track_busy || part_valid_r || acc_done_r || corr_valid_r;

`ifndef SYNTHESIS
  localparam int unsigned SYMBOL_CYCLES = M * ROWS;
  localparam int unsigned LATENCY = 1 + WAIT_CYCLES + SYMBOL_CYCLES + 3;
  localparam int unsigned LEVEL2_LATENCY = ROWS + 3;
  localparam int unsigned HOLD_CYCLES = WAIT_CYCLES + ROWS - 1;

  // Antecedents that span an edge also check the reset, because a reset held low for one
  // edge only has risen again before the assertions run at that edge

  // A clear leaves no received word, transform value or correlation behind
  logic values_set;

  always_comb begin
    values_set = 1'b0;
    for (int unsigned point = 0; point < POINTS; point++) begin
      if ((ping_r[point] != '0) || (pong_r[point] != '0)) values_set = 1'b1;
    end
  end

  a_clear_zeroes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_clear |=> (feed_y_r == '0) && (feed_cls_r == '0) && (feed_sym_r == '0) &&
      !values_set && (partial_r == '0) && (acc_r == '0) && !corr_bit_r && (corr_mag_r == '0));

  // State is one-hot
  a_state_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(state_q));

  // The level is held while a block is in flight
  a_level_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy && !i_clear |-> (i_level == level_r));

  // The registered selects follow the counters
  a_select_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (feed_read_r | ping_read_r | pong_read_r) ==
      ((fht_active || corr_active) ? ROWS'(1) << row_r : '0));

  // Stage 0 reads the feed buffer, the later stages do not
  a_load_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fht_active |-> ((state_r == S_LOAD) == (stage_r == '0)));

  // The correlator reads the feed buffer only and writes no transform value
  a_corr_feed_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      corr_active |-> (stage_r == '0) && (ping_write_r == '0) && (pong_write_r == '0));

  // A waiting block never overtakes the one in flight
  a_wait_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == S_RUN_WAIT) && wait_last |-> engine_last);

  // Every accepted block leaves a fixed number of cycles later unless cleared
  logic [LATENCY-1:0] accept_history_r;
  logic [LATENCY-1:0] level2_history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      accept_history_r <= '0;
      level2_history_r <= '0;
    end else begin
      accept_history_r <= {accept_history_r[LATENCY-2:0], feed_accept && !i_level};
      level2_history_r <= {level2_history_r[LATENCY-2:0], feed_accept && i_level};
    end
  end

  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sym_valid == (accept_history_r[LATENCY-1] || level2_history_r[LEVEL2_LATENCY-1]));

  // Pulses of back-to-back blocks are a full block apart. A level-2 block accepted
  // once the decoder is idle may leave sooner after a level-1 one.
  a_sym_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_sym_valid && !level_r |=> (!o_sym_valid || level_r) [* SYMBOL_CYCLES - 1]);

  if (ROWS > 1) begin : g_level2_spacing
    a_level2_spacing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && o_sym_valid && level_r |=> !o_sym_valid [* ROWS - 1]);
  end

  // The feed buffer is held from acceptance until its last row is read
  logic level2_hold;

  if (ROWS > 1) begin : g_level2_hold
    assign level2_hold = (level2_history_r[ROWS-2:0] != '0);
  end else begin : g_level2_free
    assign level2_hold = 1'b0;
  end

  a_feed_ready_schedule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_feed_ready == ((accept_history_r[HOLD_CYCLES-1:0] == '0) && !level2_hold));

  // Busy from acceptance until the result leaves
  a_busy_schedule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_busy == ((accept_history_r != '0) || (level2_history_r[LEVEL2_LATENCY-1:0] != '0)));

  // The unit sizes fit together
  initial begin
    if (POINTS % READS != 0) $error("2^M must be a multiple of twice BUTTERFLIES");
    if (VALUE_W < M + 4) $error("VALUE_W is too narrow for 2^M points of weight 7");
    if (LEVEL2_LATENCY > LATENCY) $error("level-2 latency must fit the history");
  end
`endif

endmodule
