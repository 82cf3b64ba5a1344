// Keystream generator for the masked Keccak unit

module igp_keystream
  import igp_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_flag_clk,
    input  logic                  i_rst_n,
    input  logic                  i_clear,
    input  logic                  i_seed,
    output logic                  o_seed_done,
    output logic                  o_seeded,
    output logic                  o_ent_req,
    input  logic                  i_ent_ack,
    input  logic [          31:0] i_ent_data,
    input  logic                  i_step,
    output logic [CHI_RAND_W-1:0] o_chi_rand,
    output logic [ REFRESH_W-1:0] o_refresh,
    output logic                  o_busy,
    output logic                  o_check_err,
    output logic                  o_fsm_err
);

  // Control states, one-hot
  typedef enum int unsigned {
    S_IDLE = 0,
    S_DRAW = 1,
    S_WARM = 2
  } state_index_e;
  localparam int unsigned NUM_STATES = 3;

  localparam logic [NUM_STATES-1:0] FSM_IDLE = NUM_STATES'(1) << S_IDLE;

  localparam int unsigned STATE_W = KS_STATE_W;
  localparam int unsigned WORD_W = 32;

  // Seed words in draw order
  localparam int unsigned WORD_COUNT_W = $clog2(KS_SEED_WORDS);
  localparam logic [WORD_COUNT_W-1:0] W_KEY_LOW = WORD_COUNT_W'(0);
  localparam logic [WORD_COUNT_W-1:0] W_KEY_MID = WORD_COUNT_W'(1);
  localparam logic [WORD_COUNT_W-1:0] W_KEY_HIGH = WORD_COUNT_W'(2);
  localparam logic [WORD_COUNT_W-1:0] W_IV_LOW = WORD_COUNT_W'(3);
  localparam logic [WORD_COUNT_W-1:0] W_IV_MID = WORD_COUNT_W'(4);
  localparam logic [WORD_COUNT_W-1:0] LAST_WORD = WORD_COUNT_W'(KS_SEED_WORDS - 1);

  localparam int unsigned WARM_COUNT_W = $clog2(KS_WARMUP_CYCLES);
  localparam logic [WARM_COUNT_W-1:0] LAST_WARM = WARM_COUNT_W'(KS_WARMUP_CYCLES - 1);

  // Load positions, Trivium bit s_k at index k - 1
  localparam int unsigned KEY_BIT0 = 0;
  localparam int unsigned IV_BIT0 = 93;
  localparam int unsigned ONES_BIT0 = 285;
  localparam int unsigned ONES_W = 3;
  localparam int unsigned KEY_HIGH_W = KS_KEY_W - 2 * WORD_W;
  localparam int unsigned IV_BASE_BIT0 = IV_BIT0 + KS_INSTANCE_W;
  localparam int unsigned IV_HIGH_W = KS_IV_W - KS_INSTANCE_W - 2 * WORD_W;

  localparam logic [KS_INSTANCES-1:0][STATE_W-1:0] LOAD_PATTERN = load_pattern();

  logic [NUM_STATES-1:0] fsm_r;
  logic [NUM_STATES-1:0] fsm_nxt;

  logic [KS_INSTANCES-1:0][STATE_W-1:0] state_r;
  logic [KS_INSTANCES-1:0][STATE_W-1:0] state_nxt;
  logic [WORD_COUNT_W-1:0] word_count_r;
  logic [WORD_COUNT_W-1:0] word_count_nxt;
  logic [WARM_COUNT_W-1:0] warm_count_r;
  logic [WARM_COUNT_W-1:0] warm_count_nxt;
  logic seeded_r;
  logic seeded_nxt;
  logic seed_done_r;
  logic seed_done_nxt;

  logic [KS_INSTANCES-1:0][STATE_W-1:0] stepped;
  logic [KS_INSTANCES-1:0][KS_STEP_BITS-1:0] stream;
  // The last instance's top bits feed neither output, and synthesis removes their logic
  /* verilator lint_off UNUSEDSIGNAL */
  logic [KS_OUT_W-1:0] stream_bits;
  /* verilator lint_on UNUSEDSIGNAL */

  logic seed_start;
  logic take;
  logic warm_last;
  logic advance;

  // Control state flops
  igp_flop #(
      .WIDTH      (NUM_STATES),
      .RESET_VALUE(FSM_IDLE)
  ) u_fsm (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (fsm_nxt),
      .o_q    (fsm_r)
  );

  assign seed_start = fsm_r[S_IDLE] && i_seed && !i_clear;
  assign take = o_ent_req && i_ent_ack;
  assign warm_last = fsm_r[S_WARM] && (warm_count_r == LAST_WARM);

  // Steps only outside a seed, every cycle of the warm-up
  assign advance = fsm_r[S_WARM] || (fsm_r[S_IDLE] && !seed_done_r && i_step);

  // Trivium instances
  for (genvar i = 0; i < KS_INSTANCES; i++) begin : g_trivium
    igp_trivium #(
        .STEPS(KS_STEP_BITS)
    ) u_trivium (
        .i_state (state_r[i]),
        .o_state (stepped[i]),
        .o_stream(stream[i])
    );
  end

  // Next state
  always_comb begin
    fsm_nxt = '0;
    if (fsm_r[S_IDLE]) begin
      if (seed_start) begin
        fsm_nxt[S_DRAW] = 1'b1;
      end else begin
        fsm_nxt[S_IDLE] = 1'b1;
      end
    end
    if (fsm_r[S_DRAW]) begin
      if (take && (word_count_r == LAST_WORD)) begin
        fsm_nxt[S_WARM] = 1'b1;
      end else begin
        fsm_nxt[S_DRAW] = 1'b1;
      end
    end
    if (fsm_r[S_WARM]) begin
      if (warm_last) begin
        fsm_nxt[S_IDLE] = 1'b1;
      end else begin
        fsm_nxt[S_WARM] = 1'b1;
      end
    end
    if (i_clear) begin
      fsm_nxt = FSM_IDLE;
    end
  end

  // Load, fill from the seed words, step
  always_comb begin
    state_nxt = state_r;
    if (seed_start) begin
      state_nxt = LOAD_PATTERN;
    end else if (take) begin
      for (int i = 0; i < KS_INSTANCES; i++) begin
        case (word_count_r)
          W_KEY_LOW: state_nxt[i][KEY_BIT0+:WORD_W] = i_ent_data;
          W_KEY_MID: state_nxt[i][KEY_BIT0+WORD_W+:WORD_W] = i_ent_data;
          W_KEY_HIGH: state_nxt[i][KEY_BIT0+2*WORD_W+:KEY_HIGH_W] = i_ent_data[KEY_HIGH_W-1:0];
          W_IV_LOW: state_nxt[i][IV_BASE_BIT0+:WORD_W] = i_ent_data;
          W_IV_MID: state_nxt[i][IV_BASE_BIT0+WORD_W+:WORD_W] = i_ent_data;
          default: state_nxt[i][IV_BASE_BIT0+2*WORD_W+:IV_HIGH_W] = i_ent_data[IV_HIGH_W-1:0];
        endcase
      end
    end else if (advance) begin
      state_nxt = stepped;
    end
    if (i_clear) begin
      state_nxt = '0;
    end
  end

  // Counters and flags
  always_comb begin
    word_count_nxt = word_count_r;
    warm_count_nxt = warm_count_r;
    seeded_nxt = seeded_r;
    if (seed_start) begin
      word_count_nxt = '0;
      seeded_nxt = 1'b0;
    end
    if (take) begin
      word_count_nxt = (word_count_r == LAST_WORD) ? '0 : word_count_r + 1'b1;
    end
    if (fsm_r[S_WARM]) begin
      warm_count_nxt = warm_last ? '0 : warm_count_r + 1'b1;
    end
    if (warm_last) begin
      seeded_nxt = 1'b1;
    end
    if (i_clear) begin
      word_count_nxt = '0;
      warm_count_nxt = '0;
      seeded_nxt = 1'b0;
    end
  end

  assign seed_done_nxt = warm_last && !i_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '0;
      word_count_r <= '0;
      warm_count_r <= '0;
      seeded_r <= 1'b0;
      seed_done_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      word_count_r <= word_count_nxt;
      warm_count_r <= warm_count_nxt;
      seeded_r <= seeded_nxt;
      seed_done_r <= seed_done_nxt;
    end
  end

  // Keystream check, held as two complementary bits on the ungated clock. A busy Keccak
  // cycle without a seed, or a step whose used bits are all zero, sets the flag at the
  // next edge, and only reset clears it. Each stream bit is the XOR of six state bits, so
  // the zero test of the used bits is a short path into the flag alone.
  logic unseeded_busy;
  logic zero_step;
  logic [1:0] flag_q;
  logic [1:0] flag_nxt;

  assign unseeded_busy = i_step && !seeded_r;
  assign zero_step = i_step && (stream_bits[KS_USED_W-1:0] == '0);

  always_comb begin
    flag_nxt = CODE_GOOD;
    if (unseeded_busy || zero_step || (flag_q != CODE_GOOD)) begin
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

  // Outputs
  assign stream_bits = stream;
  assign o_chi_rand = stream_bits[CHI_RAND_W-1:0];
  assign o_refresh = stream_bits[CHI_RAND_W+:REFRESH_W];
  assign o_seed_done = seed_done_r;
  assign o_seeded = seeded_r;
  assign o_ent_req = fsm_r[S_DRAW] && !i_clear;
  // Stay busy in the seed done cycle too, because the unit's clock may be gated once busy
  // falls and the done register would then hold its pulse
  assign o_busy = fsm_r[S_DRAW] || fsm_r[S_WARM] || seed_done_r;
  assign o_check_err = (flag_q != CODE_GOOD);
  assign o_fsm_err = !$onehot(fsm_r);

  // Instance number in the low IV bits, ones at the end of the third register
  function automatic logic [KS_INSTANCES-1:0][STATE_W-1:0] load_pattern();
    logic [KS_INSTANCES-1:0][STATE_W-1:0] pattern;
    pattern = '0;
    for (int i = 0; i < KS_INSTANCES; i++) begin
      pattern[i][IV_BIT0+:KS_INSTANCE_W] = KS_INSTANCE_W'(i);
      pattern[i][ONES_BIT0+:ONES_W] = '1;
    end
    return pattern;
  endfunction

`ifndef SYNTHESIS
  // Antecedents that span an edge also check the reset, because a reset held low for one
  // edge only has risen again before the assertions run at that edge

  // Words taken since the draw began
  logic [WORD_COUNT_W:0] taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || seed_start) begin
      taken_r <= '0;
    end else if (take) begin
      taken_r <= taken_r + 1'b1;
    end
  end

  // A step asked for while drawing is ignored
  a_draw_no_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && fsm_r[S_DRAW] && !take && !i_clear |=> $stable(
      state_r
  ));

  // The warm-up takes one step a cycle, whatever i_step does
  a_warm_one_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && fsm_r[S_WARM] && !i_clear |=> state_r == $past(
      stepped
  ));

  // Seed done is a pulse
  a_seed_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_seed_done |=> !o_seed_done);

  // A clear leaves no state and no seed behind
  a_clear_zeroes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_clear |=> (state_r == '0) && !o_seeded && !o_busy);

  // Entropy only while drawing, exactly the seed words
  a_req_in_draw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ent_req |-> fsm_r[S_DRAW]);
  a_seed_words_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> taken_r < (WORD_COUNT_W + 1)'(KS_SEED_WORDS));
  a_seed_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && fsm_r[S_DRAW] && !i_clear ##1 fsm_r[S_WARM] |->
      taken_r == (WORD_COUNT_W + 1)'(KS_SEED_WORDS));

  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_fsm_err);

  // Keystream check: a busy Keccak cycle without a seed, or a step with all used bits
  // zero, sets the flag at the next edge of the ungated clock, nothing else sets it, and
  // only reset clears it
  a_check_unseeded :
  assert property (@(posedge i_flag_clk) disable iff (!i_rst_n)
      i_rst_n && i_step && !o_seeded |=> o_check_err);
  a_check_zero_step :
  assert property (@(posedge i_flag_clk) disable iff (!i_rst_n)
      i_rst_n && i_step && ({o_refresh, o_chi_rand} == '0) |=> o_check_err);
  a_check_cause :
  assert property (@(posedge i_flag_clk) disable iff (!i_rst_n)
      i_rst_n && !o_check_err && !unseeded_busy && !zero_step |=> !o_check_err);
  a_check_sticky :
  assert property (@(posedge i_flag_clk) disable iff (!i_rst_n)
      i_rst_n && o_check_err |=> o_check_err);
`endif

endmodule
