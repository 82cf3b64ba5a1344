// GMD trial sequencer

module igp_gmd
  import igp_pkg::*;
#(
    parameter int unsigned M = GF_M,
    parameter int unsigned POLY = GF_POLY,
    parameter int unsigned N = RS_N,
    parameter int unsigned T = RS_T,
    parameter int unsigned TRIALS = GMD_TRIALS,
    parameter int unsigned ERASE_STEP = GMD_ERASE_STEP,
    parameter int unsigned MARGIN_BITS = MARGIN_W,
    parameter int unsigned INDEX_W = SYM_INDEX_W
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_clear,
    input  logic                        i_start,
    output logic                        o_busy,
    input  logic                        i_sym_valid,
    input  logic [               M-1:0] i_sym,
    input  logic [     MARGIN_BITS-1:0] i_margin,
    output logic                        o_level_done,
    output logic                        o_done,
    output logic                        o_fail,
    output logic [GC_LEVELS*TRIALS-1:0] o_trial_pass,
    input  logic [         INDEX_W-1:0] i_cand_index,
    output logic [               M-1:0] o_cand_symbol,
    output logic                        o_cand_bit,
    output logic                        o_fsm_err
);

  localparam int unsigned NSYM = 2 * T;
  localparam int unsigned RANK_DEPTH = ERASE_STEP * (TRIALS - 1);
  localparam int unsigned ERASE_W = $clog2(NSYM + 1);
  localparam int unsigned TRIAL_W = (TRIALS > 1) ? $clog2(TRIALS) : 1;

  // Control states
  localparam int unsigned ST_IDLE = 0;
  localparam int unsigned ST_RECV = 1;
  localparam int unsigned ST_LAUNCH = 2;
  localparam int unsigned ST_RUN = 3;
  localparam int unsigned ST_LEVEL = 4;
  localparam int unsigned ST_DONE = 5;
  localparam int unsigned NUM_STATES = 6;

  typedef logic [NUM_STATES-1:0] state_t;
  localparam state_t STATE_IDLE = state_t'(1'b1) << ST_IDLE;
  localparam state_t STATE_RECV = state_t'(1'b1) << ST_RECV;
  localparam state_t STATE_LAUNCH = state_t'(1'b1) << ST_LAUNCH;
  localparam state_t STATE_RUN = state_t'(1'b1) << ST_RUN;
  localparam state_t STATE_LEVEL = state_t'(1'b1) << ST_LEVEL;
  localparam state_t STATE_DONE = state_t'(1'b1) << ST_DONE;

  if (RANK_DEPTH > NSYM) begin : g_bad_depth
    $error("GMD erases more symbols than there are syndromes");
  end

  state_t                               state_q;
  state_t                               state_d;

  logic   [         N-1:0][      M-1:0] rx_r;
  logic   [         N-1:0][      M-1:0] rx_nxt;
  logic   [         N-1:0][      M-1:0] cand_r;
  logic   [         N-1:0][      M-1:0] cand_nxt;
  logic   [         N-1:0][      M-1:0] chosen_r;
  logic   [         N-1:0][      M-1:0] chosen_nxt;
  logic   [         N-1:0]              chosen_bit_r;
  logic   [         N-1:0]              chosen_bit_nxt;
  logic   [   INDEX_W-1:0]              position_r;
  logic   [   INDEX_W-1:0]              position_nxt;
  logic   [   TRIAL_W-1:0]              trial_r;
  logic   [   TRIAL_W-1:0]              trial_nxt;
  logic   [   ERASE_W-1:0]              erase_count_r;
  logic   [   ERASE_W-1:0]              erase_count_nxt;
  logic                                 level_r;
  logic                                 level_nxt;
  logic   [ GC_LEVELS-1:0][ TRIALS-1:0] pass_r;
  logic   [ GC_LEVELS-1:0][ TRIALS-1:0] pass_nxt;
  logic                                 fail_r;
  logic                                 fail_nxt;

  logic                                 restart;
  logic                                 level_restart;
  logic                                 state_onehot;
  logic                                 accept;
  logic                                 last_symbol;
  logic                                 last_trial;
  logic                                 trial_end;
  logic                                 trial_pass;
  logic                                 level_passed;
  logic                                 take_candidate;

  logic   [      NSYM-1:0][      M-1:0] syndromes;
  logic   [RANK_DEPTH-1:0][INDEX_W-1:0] ranking;
  logic   [      NSYM-1:0][INDEX_W-1:0] erasures;

  logic                                 dec_start;
  logic                                 dec_busy;
  logic                                 dec_cand_valid;
  logic   [         M-1:0]              dec_cand_sym;
  logic                                 dec_done;
  logic                                 dec_pass;
  logic                                 dec_binary;
  logic                                 dec_fsm_err;

  igp_flop #(
      .WIDTH      (NUM_STATES),
      .RESET_VALUE(STATE_IDLE)
  ) u_state (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (state_d),
      .o_q    (state_q)
  );

  assign restart = i_clear || i_start;
  assign level_restart = restart || state_q[ST_LEVEL];
  assign accept = i_sym_valid && state_q[ST_RECV];
  assign last_symbol = (position_r == INDEX_W'(N - 1));
  assign last_trial = (trial_r == TRIAL_W'(TRIALS - 1));
  assign trial_end = state_q[ST_RUN] && dec_done;

  // Receive a level's word, then run every trial in turn, level 1 before level 2
  always_comb begin
    state_d = state_q;
    if (i_clear) begin
      state_d = STATE_IDLE;
    end else if (i_start) begin
      state_d = STATE_RECV;
    end else begin
      if (state_q[ST_RECV] && accept && last_symbol) begin
        state_d = STATE_LAUNCH;
      end
      if (state_q[ST_LAUNCH]) begin
        state_d = STATE_RUN;
      end
      if (trial_end) begin
        if (!last_trial) begin
          state_d = STATE_LAUNCH;
        end else begin
          state_d = level_r ? STATE_DONE : STATE_LEVEL;
        end
      end
      if (state_q[ST_LEVEL]) begin
        state_d = STATE_RECV;
      end
      if (state_q[ST_DONE]) begin
        state_d = STATE_IDLE;
      end
    end
  end

  // Syndromes of the received word, one Horner step per symbol
  igp_rs_syndrome #(
      .M   (M),
      .POLY(POLY),
      .NSYM(NSYM)
  ) u_syndrome (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (level_restart),
      .i_valid    (accept),
      .i_sym      (i_sym),
      .o_syndromes(syndromes)
  );

  igp_gmd_rank #(
      .DEPTH      (RANK_DEPTH),
      .MARGIN_BITS(MARGIN_BITS),
      .INDEX_W    (INDEX_W)
  ) u_rank (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (level_restart),
      .i_valid    (accept),
      .i_margin   (i_margin),
      .i_position (position_r),
      .o_positions(ranking)
  );

  // Pad the ranking to the decoder's erasure list
  always_comb begin
    erasures = '0;
    for (int unsigned i = 0; i < RANK_DEPTH; i++) begin
      erasures[i] = ranking[i];
    end
  end

  assign dec_start = state_q[ST_LAUNCH];

  igp_rs_dec #(
      .M      (M),
      .POLY   (POLY),
      .N      (N),
      .T      (T),
      .INDEX_W(INDEX_W)
  ) u_dec (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (restart),
      .i_start        (dec_start),
      .i_syndromes    (syndromes),
      .i_erasures     (erasures),
      .i_erasure_count(erase_count_r),
      .o_busy         (dec_busy),
      .o_cand_valid   (dec_cand_valid),
      .i_rx_sym       (rx_r[0]),
      .o_cand_sym     (dec_cand_sym),
      .o_done         (dec_done),
      .o_pass         (dec_pass),
      .o_binary       (dec_binary),
      .o_fsm_err      (dec_fsm_err)
  );

  // A level-2 trial passes only on a binary candidate. Only trial 0 and the first
  // passing trial load the chosen word.
  assign trial_pass = dec_pass && (dec_binary || !level_r);
  assign level_passed = (pass_r[level_r] != '0);
  assign take_candidate = (trial_r == '0) || (trial_pass && !level_passed);

  // Next register values
  always_comb begin
    rx_nxt = rx_r;
    cand_nxt = cand_r;
    chosen_nxt = chosen_r;
    chosen_bit_nxt = chosen_bit_r;
    position_nxt = position_r;
    trial_nxt = trial_r;
    erase_count_nxt = erase_count_r;
    level_nxt = level_r;
    pass_nxt = pass_r;
    fail_nxt = fail_r;

    if (restart) begin
      rx_nxt = '0;
      cand_nxt = '0;
      chosen_nxt = '0;
      chosen_bit_nxt = '0;
      position_nxt = '0;
      trial_nxt = '0;
      erase_count_nxt = '0;
      level_nxt = 1'b0;
      pass_nxt = '0;
      fail_nxt = 1'b0;
    end else begin
      // Received symbols enter at the top, position 0 ends at the bottom
      if (accept) begin
        rx_nxt[N-1] = i_sym;
        for (int unsigned j = 1; j < N; j++) begin
          rx_nxt[j-1] = rx_r[j];
        end
        position_nxt = position_r + INDEX_W'(1'b1);
      end

      // Rotate the received word past the corrected stream
      if (dec_cand_valid) begin
        rx_nxt[N-1]   = rx_r[0];
        cand_nxt[N-1] = dec_cand_sym;
        for (int unsigned j = 1; j < N; j++) begin
          rx_nxt[j-1]   = rx_r[j];
          cand_nxt[j-1] = cand_r[j];
        end
      end

      if (trial_end) begin
        pass_nxt[level_r][trial_r] = trial_pass;
        if (take_candidate) begin
          if (level_r) begin
            for (int unsigned j = 0; j < N; j++) begin
              chosen_bit_nxt[j] = cand_r[j][0];
            end
          end else begin
            chosen_nxt = cand_r;
          end
        end
        if (last_trial) begin
          fail_nxt = fail_r || (!trial_pass && !level_passed);
        end else begin
          trial_nxt = trial_r + TRIAL_W'(1'b1);
          erase_count_nxt = erase_count_r + ERASE_W'(ERASE_STEP);
        end
      end

      // Start the level-2 word from position 0 and trial 0
      if (state_q[ST_LEVEL]) begin
        position_nxt = '0;
        trial_nxt = '0;
        erase_count_nxt = '0;
        level_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_r <= '0;
      cand_r <= '0;
      chosen_r <= '0;
      chosen_bit_r <= '0;
      position_r <= '0;
      trial_r <= '0;
      erase_count_r <= '0;
      level_r <= 1'b0;
      pass_r <= '0;
      fail_r <= 1'b0;
    end else begin
      rx_r <= rx_nxt;
      cand_r <= cand_nxt;
      chosen_r <= chosen_nxt;
      chosen_bit_r <= chosen_bit_nxt;
      position_r <= position_nxt;
      trial_r <= trial_nxt;
      erase_count_r <= erase_count_nxt;
      level_r <= level_nxt;
      pass_r <= pass_nxt;
      fail_r <= fail_nxt;
    end
  end

  // Read port of both decoded words
  always_comb begin
    o_cand_symbol = '0;
    o_cand_bit = 1'b0;
    for (int unsigned j = 0; j < N; j++) begin
      if (i_cand_index == INDEX_W'(j)) begin
        o_cand_symbol = chosen_r[j];
        o_cand_bit = chosen_bit_r[j];
      end
    end
  end

  assign o_busy = !state_q[ST_IDLE];
  assign o_level_done = state_q[ST_LEVEL];
  assign o_done = state_q[ST_DONE];
  assign o_fail = fail_r;
  assign o_trial_pass = pass_r;
  // Exactly one state bit set
  assign state_onehot = (state_q != '0) && ((state_q & (state_q - state_t'(1'b1))) == '0);
  assign o_fsm_err = !state_onehot || dec_fsm_err;

  // Assertions, each one expression so that formal tools read them
  // Checks that look back over an edge also ask that the reset was high at that edge,
  // because a reset held low for one edge only has risen again before the assertions run

  a_state_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_onehot);

  // A clear zeroes the received word, the candidate and both decoded words. The check
  // is on the next values, so that it holds in every state and costs the timing
  // proofs nothing.
  a_clear_zeroes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_clear || ((rx_nxt == '0) && (cand_nxt == '0) && (chosen_nxt == '0) &&
      (chosen_bit_nxt == '0)));

  // Each level ends after its last trial, level 1 first, and the sequencer then waits
  // idle for the next word
  a_level_done_after_trials :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_level_done || !$past(
      i_rst_n
  ) || ($past(
      state_q[ST_RUN]
  ) && !level_r));

  a_done_after_trials :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_done || !$past(
      i_rst_n
  ) || ($past(
      state_q[ST_RUN]
  ) && level_r));

  a_idle_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      o_done
  ) || !$past(
      i_rst_n
  ) || state_q[ST_IDLE] || $past(
      i_start
  ));

  a_leave_idle_on_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      state_q[ST_IDLE]
  ) || !$past(
      i_rst_n
  ) || state_q[ST_IDLE] || $past(
      i_start
  ));

  a_no_symbol_in_trials :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_sym_valid || !(state_q[ST_LAUNCH] || state_q[ST_RUN] || state_q[ST_LEVEL] ||
      state_q[ST_DONE]));

  a_decoder_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !dec_start || !dec_busy);

  a_decoder_done_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !dec_done || state_q[ST_RUN]);

  a_stream_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !dec_cand_valid || state_q[ST_RUN]);

  // A passing level-2 trial leaves a binary chosen word
  a_level2_binary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(trial_end && level_r && trial_pass) || dec_binary);

`ifndef SYNTHESIS
  // Trials follow each level's last symbol and each other back to back, so with the
  // decoder's fixed schedule each level takes a fixed number of cycles
  logic             word_open_r;
  logic             level2_r;
  logic [INDEX_W:0] symbols_r;
  logic [TRIAL_W:0] trials_done_r;
  logic             launch_due_r;
  logic             level_due_r;
  logic             done_due_r;
  logic             symbol_taken;
  logic             word_last;
  logic             trials_left;

  assign symbol_taken = i_sym_valid && o_busy && (symbols_r < (INDEX_W + 1)'(N));
  assign word_last = symbol_taken && (symbols_r == (INDEX_W + 1)'(N - 1));
  assign trials_left = (trials_done_r != (TRIAL_W + 1)'(TRIALS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      word_open_r <= 1'b0;
    end else if (i_start) begin
      word_open_r <= 1'b1;
    end else if (o_done) begin
      word_open_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      level2_r <= 1'b0;
      symbols_r <= '0;
      trials_done_r <= '0;
      launch_due_r <= 1'b0;
      level_due_r <= 1'b0;
      done_due_r <= 1'b0;
    end else begin
      if (symbol_taken) symbols_r <= symbols_r + 1'b1;
      if (dec_done) trials_done_r <= trials_done_r + 1'b1;
      if (level_due_r) begin
        level2_r <= 1'b1;
        symbols_r <= '0;
        trials_done_r <= '0;
      end
      launch_due_r <= word_last || (dec_done && trials_left);
      level_due_r  <= dec_done && !trials_left && !level2_r;
      done_due_r   <= dec_done && !trials_left && level2_r;
    end
  end

  a_accept_schedule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept == symbol_taken);

  a_busy_schedule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy == word_open_r);

  a_launch_schedule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_start == launch_due_r);

  a_level_schedule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_level_done == level_due_r);

  a_done_schedule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done == done_due_r);
`endif

endmodule
