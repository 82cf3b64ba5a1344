// RM spectrum top-two tracker

module igp_rm_top_two #(
    parameter int unsigned M = 6,
    parameter int unsigned BUTTERFLIES = 8,
    parameter int unsigned VALUE_W = 10,
    parameter int unsigned MARGIN_BITS = 9,
    parameter int unsigned ROW_W = 2
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_clear,
    input  logic                                i_valid,
    input  logic                                i_first,
    input  logic                                i_last,
    input  logic [      ROW_W-1:0]              i_row,
    input  logic [BUTTERFLIES-1:0][VALUE_W-1:0] i_low,
    input  logic [BUTTERFLIES-1:0][VALUE_W-1:0] i_high,
    output logic                                o_busy,
    output logic                                o_valid,
    output logic [          M-1:0]              o_sym,
    output logic [MARGIN_BITS-1:0]              o_margin
);

  localparam int unsigned MAG_W = MARGIN_BITS;
  localparam int unsigned INDEX_W = M - 1;
  localparam int unsigned LEAF_W = $clog2(BUTTERFLIES);
  localparam int unsigned HALVES = 2;
  localparam int unsigned GROUPS = 2;

  typedef struct packed {
    logic [MAG_W-1:0]   top;
    logic [MAG_W-1:0]   runner;
    logic [INDEX_W-1:0] index;
  } rank_t;

  // Merge two ranks, the lower one covering the smaller indices so it wins a tie
  function automatic rank_t merge(rank_t lower, rank_t upper);
    rank_t result;
    if (lower.top >= upper.top) begin
      result = lower;
      result.runner = (lower.runner >= upper.top) ? lower.runner : upper.top;
    end else begin
      result = upper;
      result.runner = (upper.runner >= lower.top) ? upper.runner : lower.top;
    end
    return result;
  endfunction

  // Build a leaf rank from one spectrum value
  function automatic rank_t leaf(logic [VALUE_W-1:0] value, logic [ROW_W-1:0] row,
                                 int unsigned slot);
    rank_t result;
    result.top = value[VALUE_W-1] ? MAG_W'(-value) : MAG_W'(value);
    result.runner = '0;
    result.index = INDEX_W'((32'(row) << LEAF_W) + slot);
    return result;
  endfunction

  // Input register
  logic [BUTTERFLIES-1:0][VALUE_W-1:0] low_r;
  logic [BUTTERFLIES-1:0][VALUE_W-1:0] low_nxt;
  logic [BUTTERFLIES-1:0][VALUE_W-1:0] high_r;
  logic [BUTTERFLIES-1:0][VALUE_W-1:0] high_nxt;
  logic [ROW_W-1:0] row_r;
  logic [ROW_W-1:0] row_nxt;
  logic in_valid_r;
  logic in_first_r;
  logic in_last_r;

  always_comb begin
    low_nxt  = low_r;
    high_nxt = high_r;
    row_nxt  = row_r;
    if (i_clear) begin
      low_nxt  = '0;
      high_nxt = '0;
      row_nxt  = '0;
    end else if (i_valid) begin
      low_nxt  = i_low;
      high_nxt = i_high;
      row_nxt  = i_row;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_r  <= '0;
      high_r <= '0;
      row_r  <= '0;
    end else begin
      low_r  <= low_nxt;
      high_r <= high_nxt;
      row_r  <= row_nxt;
    end
  end

  // Reduce each half to two group ranks
  rank_t node[HALVES][2:2*BUTTERFLIES-1];
  rank_t group_nxt[HALVES][GROUPS];
  rank_t group_r[HALVES][GROUPS];
  logic group_valid_r;
  logic group_first_r;
  logic group_last_r;

  always_comb begin
    for (int unsigned half = 0; half < HALVES; half++) begin
      for (int unsigned slot = 0; slot < BUTTERFLIES; slot++) begin
        node[half][BUTTERFLIES+slot] = leaf(half == 0 ? low_r[slot] : high_r[slot], row_r, slot);
      end
      for (int unsigned pos = BUTTERFLIES - 1; pos >= 2; pos--) begin
        node[half][pos] = merge(node[half][2*pos], node[half][2*pos+1]);
      end
    end

    group_nxt = group_r;
    if (i_clear) begin
      group_nxt = '{default: '0};
    end else if (in_valid_r) begin
      for (int unsigned half = 0; half < HALVES; half++) begin
        group_nxt[half][0] = node[half][2];
        group_nxt[half][1] = node[half][3];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_r <= '{default: '0};
    end else begin
      group_r <= group_nxt;
    end
  end

  // Fold the groups into the running rank of each half. Indices within a half only
  // grow from row to row, so the older rank wins a tie without an index compare.
  rank_t row_rank[HALVES];
  rank_t run_nxt[HALVES];
  rank_t run_r[HALVES];
  logic run_done_r;

  always_comb begin
    run_nxt = run_r;
    for (int unsigned half = 0; half < HALVES; half++) begin
      row_rank[half] = merge(group_r[half][0], group_r[half][1]);
    end
    if (i_clear) begin
      run_nxt = '{default: '0};
    end else if (group_valid_r) begin
      for (int unsigned half = 0; half < HALVES; half++) begin
        run_nxt[half] = group_first_r ? row_rank[half] : merge(run_r[half], row_rank[half]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= '{default: '0};
    end else begin
      run_r <= run_nxt;
    end
  end

  // Merge the halves and form the symbol and margin
  rank_t best;
  logic best_high;
  logic [M-1:0] sym_nxt;
  logic [M-1:0] sym_r;
  logic [MARGIN_BITS-1:0] margin_nxt;
  logic [MARGIN_BITS-1:0] margin_r;
  logic sym_valid_r;

  always_comb begin
    best = merge(run_r[0], run_r[1]);
    best_high = (run_r[1].top > run_r[0].top);
    sym_nxt = sym_r;
    margin_nxt = margin_r;
    if (i_clear) begin
      sym_nxt = '0;
      margin_nxt = '0;
    end else if (run_done_r) begin
      sym_nxt = {best_high, best.index};
      margin_nxt = best.top - best.runner;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sym_r <= '0;
      margin_r <= '0;
    end else begin
      sym_r <= sym_nxt;
      margin_r <= margin_nxt;
    end
  end

  // Pipeline valid flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      in_valid_r <= 1'b0;
      in_first_r <= 1'b0;
      in_last_r <= 1'b0;
      group_valid_r <= 1'b0;
      group_first_r <= 1'b0;
      group_last_r <= 1'b0;
      run_done_r <= 1'b0;
      sym_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
      in_first_r <= i_valid & i_first;
      in_last_r <= i_valid & i_last;
      group_valid_r <= in_valid_r;
      group_first_r <= in_first_r;
      group_last_r <= in_last_r;
      run_done_r <= group_last_r;
      sym_valid_r <= run_done_r;
    end
  end

  assign o_busy = in_valid_r | group_valid_r | run_done_r | sym_valid_r;
  assign o_valid = sym_valid_r;
  assign o_sym = sym_r;
  assign o_margin = margin_r;

`ifndef SYNTHESIS
  // Antecedents that span an edge also check the reset, because a reset held low for one
  // edge only has risen again before the assertions run at that edge

  // A clear leaves no transform value or decided symbol behind
  a_clear_zeroes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_clear |=> (low_r == '0) && (high_r == '0) && (sym_r == '0) && (margin_r == '0));

  // A new symbol starts only after the last row of the one before
  a_first_before_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_valid && i_first |-> !in_valid_r || in_last_r);

  // The result is a one-cycle pulse
  a_valid_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_valid |=> !o_valid);

  // No spectrum value reaches the negative limit
  for (genvar slot = 0; slot < BUTTERFLIES; slot++) begin : g_range
    a_low_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) in_valid_r |-> low_r[slot] != {1'b1, {(VALUE_W - 1) {1'b0}}});
    a_high_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) in_valid_r |-> high_r[slot] != {1'b1, {(VALUE_W - 1) {1'b0}}});
  end

  // Margins fit the output
  initial begin
    if (MARGIN_BITS + 1 != VALUE_W) $error("MARGIN_BITS must be one less than VALUE_W");
  end
`endif

endmodule
