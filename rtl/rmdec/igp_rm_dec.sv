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
    output logic                   o_busy,
    input  logic                   i_feed_valid,
    input  logic [     (1<<M)-1:0] i_feed_y,
    input  logic [   2*(1<<M)-1:0] i_feed_cls,
    output logic                   o_feed_ready,
    output logic                   o_sym_valid,
    output logic [            M:0] o_sym,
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
  localparam int unsigned STATE_W = 5;

  // Control states, one-hot
  typedef enum logic [STATE_W-1:0] {
    S_IDLE     = 5'b00001,
    S_WAIT     = 5'b00010,
    S_LOAD     = 5'b00100,
    S_RUN      = 5'b01000,
    S_RUN_WAIT = 5'b10000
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

  logic feed_accept;
  logic engine_active;
  logic waiting;
  logic row_last;
  logic stage_last;
  logic engine_last;
  logic wait_last;

  // Decode the state
  assign engine_active = (state_r == S_LOAD) || (state_r == S_RUN) || (state_r == S_RUN_WAIT);
  assign waiting = (state_r == S_WAIT) || (state_r == S_RUN_WAIT);
  assign row_last = (row_r == ROW_W'(ROWS - 1));
  assign stage_last = (stage_r == STAGE_W'(M - 1));
  assign engine_last = row_last && stage_last;
  assign wait_last = (wait_r == WAIT_W'(WAIT_CYCLES - 1));

  // The feed buffer is free once the last row of stage 0 is read
  assign o_feed_ready = (state_r == S_IDLE) || (state_r == S_RUN) || ((state_r == S_LOAD) && row_last);
  assign feed_accept = i_feed_valid && o_feed_ready;

  // Sequence the symbols. A symbol always waits WAIT_CYCLES in the feed buffer before
  // stage 0, the time a symbol accepted behind another needs, so its result leaves a
  // fixed number of cycles after acceptance whatever ran before it.
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      S_IDLE: begin
        if (feed_accept) state_nxt = S_WAIT;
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
    if (engine_active) begin
      row_nxt = row_last ? '0 : row_r + 1'b1;
      if (row_last) stage_nxt = stage_last ? '0 : stage_r + 1'b1;
    end
    if (waiting) wait_nxt = wait_last ? '0 : wait_r + 1'b1;
    if (i_clear) begin
      row_nxt   = '0;
      stage_nxt = '0;
      wait_nxt  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_r   <= '0;
      stage_r <= '0;
      wait_r  <= '0;
    end else begin
      row_r   <= row_nxt;
      stage_r <= stage_nxt;
      wait_r  <= wait_nxt;
    end
  end

  // Feed buffer
  logic [  POINTS-1:0] feed_y_r;
  logic [  POINTS-1:0] feed_y_nxt;
  logic [2*POINTS-1:0] feed_cls_r;
  logic [2*POINTS-1:0] feed_cls_nxt;

  always_comb begin
    feed_y_nxt   = feed_y_r;
    feed_cls_nxt = feed_cls_r;
    if (i_clear) begin
      feed_y_nxt   = '0;
      feed_cls_nxt = '0;
    end else if (feed_accept) begin
      feed_y_nxt   = i_feed_y;
      feed_cls_nxt = i_feed_cls;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      feed_y_r   <= '0;
      feed_cls_r <= '0;
    end else begin
      feed_y_r   <= feed_y_nxt;
      feed_cls_r <= feed_cls_nxt;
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
  logic engine_active_nxt;
  logic stage_first_nxt;
  logic stage_last_nxt;

  // The selects come straight from flops because the read, butterfly and write fill the cycle
  always_comb begin
    engine_active_nxt = (state_nxt == S_LOAD) || (state_nxt == S_RUN) || (state_nxt == S_RUN_WAIT);
    stage_first_nxt = (stage_nxt == '0);
    stage_last_nxt = (stage_nxt == STAGE_W'(M - 1));
    for (int unsigned row = 0; row < ROWS; row++) begin
      automatic logic row_hit = engine_active_nxt && (row_nxt == ROW_W'(row));
      feed_read_nxt[row]  = row_hit && stage_first_nxt;
      ping_read_nxt[row]  = row_hit && stage_nxt[0];
      pong_read_nxt[row]  = row_hit && !stage_nxt[0] && !stage_first_nxt;
      ping_write_nxt[row] = row_hit && !stage_nxt[0] && !stage_last_nxt;
      pong_write_nxt[row] = row_hit && stage_nxt[0] && !stage_last_nxt;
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
          y   = y | feed_y_r[point];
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
      .i_valid (engine_active && stage_last),
      .i_first (row_r == '0),
      .i_last  (row_last),
      .i_row   (row_r),
      .i_low   (sum),
      .i_high  (difference),
      .o_busy  (track_busy),
      .o_valid (o_sym_valid),
      .o_sym   (o_sym),
      .o_margin(o_margin)
  );

  assign o_busy = (state_r != S_IDLE) || track_busy;

`ifndef SYNTHESIS
  localparam int unsigned SYMBOL_CYCLES = M * ROWS;
  localparam int unsigned LATENCY = 1 + WAIT_CYCLES + SYMBOL_CYCLES + 3;

  // Antecedents that span an edge also check the reset, because a reset held low for one
  // edge only has risen again before the assertions run at that edge

  // A clear leaves no received word or transform value behind
  logic values_set;

  always_comb begin
    values_set = 1'b0;
    for (int unsigned point = 0; point < POINTS; point++) begin
      if ((ping_r[point] != '0) || (pong_r[point] != '0)) values_set = 1'b1;
    end
  end

  a_clear_zeroes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_clear |=> (feed_y_r == '0) && (feed_cls_r == '0) && !values_set);

  // State is one-hot
  a_state_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(state_q));

  // The registered selects follow the counters
  a_select_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (feed_read_r | ping_read_r | pong_read_r) == (engine_active ? ROWS'(1) << row_r : '0));

  // Stage 0 reads the feed buffer, the later stages do not
  a_load_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) engine_active |-> ((state_r == S_LOAD) == (stage_r == '0)));

  // A waiting symbol never overtakes the one in flight
  a_wait_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == S_RUN_WAIT) && wait_last |-> engine_last);

  // Every accepted symbol leaves a fixed number of cycles later unless cleared
  logic [LATENCY-1:0] accept_history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      accept_history_r <= '0;
    end else begin
      accept_history_r <= {accept_history_r[LATENCY-2:0], feed_accept};
    end
  end

  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sym_valid == accept_history_r[LATENCY-1]);

  // Pulses of back-to-back symbols are a full symbol apart
  a_sym_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_sym_valid |=> !o_sym_valid [* SYMBOL_CYCLES - 1]);

  // The feed buffer is held from acceptance until stage 0 reads its last row
  localparam int unsigned HOLD_CYCLES = WAIT_CYCLES + ROWS - 1;

  a_feed_ready_schedule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_feed_ready == (accept_history_r[HOLD_CYCLES-1:0] == '0));

  // Busy from acceptance until the result leaves
  a_busy_schedule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy == (accept_history_r != '0));

  // The unit sizes fit together
  initial begin
    if (POINTS % READS != 0) $error("2^M must be a multiple of twice BUTTERFLIES");
    if (VALUE_W < M + 4) $error("VALUE_W is too narrow for 2^M points of weight 7");
  end
`endif

endmodule
