// Errors-and-erasures Reed-Solomon decoder

module igp_rs_dec
  import igp_pkg::*;
  import igp_rs_pkg::*;
#(
    parameter int unsigned M = GF_M,
    parameter int unsigned POLY = GF_POLY,
    parameter int unsigned N = RS_N,
    parameter int unsigned T = RS_T,
    parameter int unsigned INDEX_W = SYM_INDEX_W,
    localparam int unsigned NSYM = 2 * T,
    localparam int unsigned ERASE_W = $clog2(NSYM + 1)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_clear,
    input  logic                            i_start,
    input  logic [   NSYM-1:0][      M-1:0] i_syndromes,      // entry k is S_(k+1)
    input  logic [   NSYM-1:0][INDEX_W-1:0] i_erasures,       // positions in ranking order
    input  logic [ERASE_W-1:0]              i_erasure_count,
    output logic                            o_busy,
    output logic                            o_cand_valid,
    input  logic [      M-1:0]              i_rx_sym,
    output logic [      M-1:0]              o_cand_sym,
    output logic                            o_done,
    output logic                            o_pass,
    output logic                            o_binary,
    output logic                            o_fsm_err
);

  localparam int unsigned COEF = NSYM + 1;
  localparam int unsigned FORNEY_LAT = forney_latency(M);
  localparam int unsigned LOCATOR_ROWS = 2 ** INDEX_W;
  localparam int unsigned CHIEN_LAST = N - 1 + FORNEY_LAT;
  // Wide enough for the Chien count and for twice the largest length, 4 NSYM
  localparam int unsigned STEP_W = $clog2(CHIEN_LAST + 4 * NSYM + 1);

  // Control states
  localparam int unsigned ST_IDLE = 0;
  localparam int unsigned ST_PREP = 1;
  localparam int unsigned ST_DELTA = 2;
  localparam int unsigned ST_UPDATE = 3;
  localparam int unsigned ST_OMEGA = 4;
  localparam int unsigned ST_LOAD = 5;
  localparam int unsigned ST_CHIEN = 6;
  localparam int unsigned ST_DONE = 7;
  localparam int unsigned NUM_STATES = 8;

  typedef logic [NUM_STATES-1:0] state_t;
  localparam state_t STATE_IDLE = state_t'(1'b1) << ST_IDLE;
  localparam state_t STATE_PREP = state_t'(1'b1) << ST_PREP;
  localparam state_t STATE_DELTA = state_t'(1'b1) << ST_DELTA;
  localparam state_t STATE_UPDATE = state_t'(1'b1) << ST_UPDATE;
  localparam state_t STATE_OMEGA = state_t'(1'b1) << ST_OMEGA;
  localparam state_t STATE_LOAD = state_t'(1'b1) << ST_LOAD;
  localparam state_t STATE_CHIEN = state_t'(1'b1) << ST_CHIEN;
  localparam state_t STATE_DONE = state_t'(1'b1) << ST_DONE;

  // Erasure locators, entry p = alpha^(N-1-p), zero past the word so every index reads a value
  function automatic logic [LOCATOR_ROWS-1:0][M-1:0] locator_table();
    for (int unsigned p = 0; p < LOCATOR_ROWS; p++) begin
      locator_table[p] = (p < N) ? M'(gf_alpha_pow(M, POLY, N - 1 - p)) : '0;
    end
  endfunction

  // Chien start and step factors, coefficient i starts at x = alpha^(1-N)
  function automatic logic [COEF-1:0][M-1:0] power_table(bit inverse, int unsigned factor,
                                                         int unsigned offset);
    for (int unsigned i = 0; i < COEF; i++) begin
      if (inverse) begin
        power_table[i] = M'(gf_alpha_inv_pow(M, POLY, factor * (i + offset)));
      end else begin
        power_table[i] = M'(gf_alpha_pow(M, POLY, factor * (i + offset)));
      end
    end
  endfunction

  localparam logic [LOCATOR_ROWS-1:0][M-1:0] LOCATORS = locator_table();
  localparam logic [COEF-1:0][M-1:0] LAMBDA_START = power_table(1'b1, N - 1, 0);
  localparam logic [COEF-1:0][M-1:0] LAMBDA_STEP = power_table(1'b0, 1, 0);
  localparam logic [COEF-1:0][M-1:0] OMEGA_START = power_table(1'b1, N - 1, 1);
  localparam logic [COEF-1:0][M-1:0] OMEGA_STEP = power_table(1'b0, 1, 1);

  state_t                            state_q;
  state_t                            state_d;

  logic   [ STEP_W-1:0]              step_r;
  logic   [ STEP_W-1:0]              step_nxt;

  // Key equation registers
  logic   [   NSYM-1:0][      M-1:0] queue_r;
  logic   [   NSYM-1:0][      M-1:0] queue_nxt;
  logic   [   NSYM-1:0][      M-1:0] window_r;
  logic   [   NSYM-1:0][      M-1:0] window_nxt;
  logic   [   NSYM-1:0][INDEX_W-1:0] erasure_r;
  logic   [   NSYM-1:0][INDEX_W-1:0] erasure_nxt;
  logic   [ERASE_W-1:0]              erase_left_r;
  logic   [ERASE_W-1:0]              erase_left_nxt;
  logic   [ STEP_W-1:0]              erase_total_r;
  logic   [ STEP_W-1:0]              erase_total_nxt;
  logic   [   COEF-1:0][      M-1:0] lambda_r;
  logic   [   COEF-1:0][      M-1:0] lambda_nxt;
  logic   [   COEF-1:0][      M-1:0] b_r;
  logic   [   COEF-1:0][      M-1:0] b_nxt;
  logic   [   NSYM-1:0][      M-1:0] omega_r;
  logic   [   NSYM-1:0][      M-1:0] omega_nxt;
  logic   [      M-1:0]              gamma_r;
  logic   [      M-1:0]              gamma_nxt;
  logic   [      M-1:0]              delta_r;
  logic   [      M-1:0]              delta_nxt;
  logic   [ STEP_W-1:0]              len_r;
  logic   [ STEP_W-1:0]              len_nxt;

  logic                              erasure_step;
  logic                              take_lambda;
  logic   [ STEP_W-1:0]              len_twice;
  logic   [ STEP_W-1:0]              len_bound;

  logic   [   NSYM-1:0][      M-1:0] inner_terms;
  logic   [      M-1:0]              inner;
  logic   [   COEF-1:0][      M-1:0] scaled_lambda;
  logic   [   COEF-1:0][      M-1:0] b_shifted;
  logic   [   COEF-1:0][      M-1:0] shift_terms;
  logic   [   COEF-1:0][      M-1:0] lambda_update;
  logic   [   COEF-1:0][      M-1:0] lambda_start;
  logic   [   COEF-1:0][      M-1:0] lambda_step;
  logic   [   NSYM-1:0][      M-1:0] omega_start;
  logic   [   NSYM-1:0][      M-1:0] omega_step;

  // Chien sums and Forney output
  logic                              chien_feed;
  logic   [      M-1:0]              lambda_eval;
  logic   [      M-1:0]              lambda_odd;
  logic   [      M-1:0]              omega_eval;
  logic                              error_valid;
  logic   [      M-1:0]              error_value;
  logic   [   NSYM-1:0][      M-1:0] recheck;
  logic                              binary_r;
  logic                              binary_nxt;
  logic                              restart;
  logic                              state_onehot;

  igp_flop #(
      .WIDTH      (NUM_STATES),
      .RESET_VALUE(STATE_IDLE)
  ) u_state (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (state_d),
      .o_q    (state_q)
  );

  // Step through the fixed schedule
  always_comb begin
    state_d = state_q;
    if (i_clear) begin
      state_d = STATE_IDLE;
    end else if (i_start) begin
      state_d = STATE_PREP;
    end else begin
      if (state_q[ST_PREP]) begin
        state_d = STATE_DELTA;
      end
      if (state_q[ST_DELTA]) begin
        state_d = STATE_UPDATE;
      end
      if (state_q[ST_UPDATE]) begin
        state_d = (step_r == STEP_W'(NSYM)) ? STATE_OMEGA : STATE_DELTA;
      end
      if (state_q[ST_OMEGA]) begin
        state_d = (step_r == STEP_W'(NSYM)) ? STATE_LOAD : STATE_OMEGA;
      end
      if (state_q[ST_LOAD]) begin
        state_d = STATE_CHIEN;
      end
      if (state_q[ST_CHIEN]) begin
        state_d = (step_r == STEP_W'(CHIEN_LAST)) ? STATE_DONE : STATE_CHIEN;
      end
      if (state_q[ST_DONE]) begin
        state_d = STATE_IDLE;
      end
    end
  end

  // Discrepancy and Omega coefficients share one inner product
  for (genvar i = 0; i < NSYM; i++) begin : g_inner
    igp_gf_mul #(
        .M   (M),
        .POLY(POLY)
    ) u_inner_mul (
        .i_a(lambda_r[i]),
        .i_b(window_r[i]),
        .o_p(inner_terms[i])
    );
  end

  always_comb begin
    inner = '0;
    for (int unsigned i = 0; i < NSYM; i++) begin
      inner ^= inner_terms[i];
    end
  end

  // B equals Lambda and gamma is still one through the erasure steps, so the error update
  // gamma Lambda + X x B also forms the erasure product Lambda (1 + X x)
  assign erasure_step = (erase_left_r != '0);

  always_comb begin
    b_shifted[0] = '0;
    for (int unsigned i = 1; i < COEF; i++) begin
      b_shifted[i] = b_r[i-1];
    end
  end

  for (genvar i = 0; i < COEF; i++) begin : g_update
    igp_gf_mul #(
        .M   (M),
        .POLY(POLY)
    ) u_scale_mul (
        .i_a(gamma_r),
        .i_b(lambda_r[i]),
        .o_p(scaled_lambda[i])
    );

    igp_gf_mul #(
        .M   (M),
        .POLY(POLY)
    ) u_shift_mul (
        .i_a(delta_r),
        .i_b(b_shifted[i]),
        .o_p(shift_terms[i])
    );

    assign lambda_update[i] = scaled_lambda[i] ^ shift_terms[i];

    igp_gf_mul #(
        .M   (M),
        .POLY(POLY)
    ) u_lambda_start_mul (
        .i_a(lambda_r[i]),
        .i_b(LAMBDA_START[i]),
        .o_p(lambda_start[i])
    );

    igp_gf_mul #(
        .M   (M),
        .POLY(POLY)
    ) u_lambda_step_mul (
        .i_a(lambda_r[i]),
        .i_b(LAMBDA_STEP[i]),
        .o_p(lambda_step[i])
    );
  end

  for (genvar k = 0; k < NSYM; k++) begin : g_omega
    igp_gf_mul #(
        .M   (M),
        .POLY(POLY)
    ) u_omega_start_mul (
        .i_a(omega_r[k]),
        .i_b(OMEGA_START[k]),
        .o_p(omega_start[k])
    );

    igp_gf_mul #(
        .M   (M),
        .POLY(POLY)
    ) u_omega_step_mul (
        .i_a(omega_r[k]),
        .i_b(OMEGA_STEP[k]),
        .o_p(omega_step[k])
    );
  end

  // Length change test 2L <= r - 1 + delta
  assign len_twice   = {len_r[STEP_W-2:0], 1'b0};
  assign len_bound   = step_r + erase_total_r - STEP_W'(1'b1);
  assign take_lambda = (delta_r != '0) && (len_twice <= len_bound);

  // Next register values
  always_comb begin
    step_nxt = step_r;
    queue_nxt = queue_r;
    window_nxt = window_r;
    erasure_nxt = erasure_r;
    erase_left_nxt = erase_left_r;
    erase_total_nxt = erase_total_r;
    lambda_nxt = lambda_r;
    b_nxt = b_r;
    omega_nxt = omega_r;
    gamma_nxt = gamma_r;
    delta_nxt = delta_r;
    len_nxt = len_r;

    if (i_clear) begin
      step_nxt = '0;
      queue_nxt = '0;
      window_nxt = '0;
      erasure_nxt = '0;
      erase_left_nxt = '0;
      erase_total_nxt = '0;
      lambda_nxt = '0;
      b_nxt = '0;
      omega_nxt = '0;
      gamma_nxt = '0;
      delta_nxt = '0;
      len_nxt = '0;
    end else if (i_start) begin
      step_nxt = '0;
      queue_nxt = i_syndromes;
      window_nxt = '0;
      erasure_nxt = i_erasures;
      erase_left_nxt = i_erasure_count;
      erase_total_nxt = STEP_W'(i_erasure_count);
      lambda_nxt = '0;
      lambda_nxt[0] = M'(1'b1);
      b_nxt = '0;
      b_nxt[0] = M'(1'b1);
      omega_nxt = '0;
      gamma_nxt = M'(1'b1);
      delta_nxt = '0;
      len_nxt = '0;
    end else begin
      // Shift the next syndrome into the window
      if (state_q[ST_PREP] || (state_q[ST_UPDATE] && step_r != STEP_W'(NSYM)) ||
          (state_q[ST_OMEGA] && step_r != STEP_W'(NSYM))) begin
        window_nxt[0] = queue_r[0];
        queue_nxt[NSYM-1] = queue_r[0];
        for (int unsigned i = 1; i < NSYM; i++) begin
          window_nxt[i]  = window_r[i-1];
          queue_nxt[i-1] = queue_r[i];
        end
      end

      if (state_q[ST_PREP]) begin
        step_nxt = STEP_W'(1'b1);
      end

      if (state_q[ST_DELTA]) begin
        delta_nxt = erasure_step ? LOCATORS[erasure_r[0]] : inner;
      end

      if (state_q[ST_UPDATE]) begin
        lambda_nxt = lambda_update;
        if (erasure_step) begin
          b_nxt = lambda_update;
          len_nxt = len_r + STEP_W'(1'b1);
          erasure_nxt[NSYM-1] = '0;
          for (int unsigned i = 1; i < NSYM; i++) begin
            erasure_nxt[i-1] = erasure_r[i];
          end
          erase_left_nxt = erase_left_r - ERASE_W'(1'b1);
        end else if (take_lambda) begin
          b_nxt = lambda_r;
          len_nxt = step_r + erase_total_r - len_r;
          gamma_nxt = delta_r;
        end else begin
          b_nxt[0] = '0;
          for (int unsigned i = 1; i < COEF; i++) begin
            b_nxt[i] = b_r[i-1];
          end
        end
        if (step_r == STEP_W'(NSYM)) begin
          window_nxt = '0;
          step_nxt   = '0;
        end else begin
          step_nxt = step_r + STEP_W'(1'b1);
        end
      end

      // Omega coefficients enter at the top and move down
      if (state_q[ST_OMEGA]) begin
        if (step_r != '0) begin
          omega_nxt[NSYM-1] = inner;
          for (int unsigned k = 1; k < NSYM; k++) begin
            omega_nxt[k-1] = omega_r[k];
          end
        end
        step_nxt = step_r + STEP_W'(1'b1);
      end

      if (state_q[ST_LOAD]) begin
        lambda_nxt = lambda_start;
        omega_nxt  = omega_start;
        step_nxt   = '0;
      end

      if (state_q[ST_CHIEN]) begin
        lambda_nxt = lambda_step;
        omega_nxt  = omega_step;
        step_nxt   = step_r + STEP_W'(1'b1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
      queue_r <= '0;
      window_r <= '0;
      erasure_r <= '0;
      erase_left_r <= '0;
      erase_total_r <= '0;
      lambda_r <= '0;
      b_r <= '0;
      omega_r <= '0;
      gamma_r <= '0;
      delta_r <= '0;
      len_r <= '0;
    end else begin
      step_r <= step_nxt;
      queue_r <= queue_nxt;
      window_r <= window_nxt;
      erasure_r <= erasure_nxt;
      erase_left_r <= erase_left_nxt;
      erase_total_r <= erase_total_nxt;
      lambda_r <= lambda_nxt;
      b_r <= b_nxt;
      omega_r <= omega_nxt;
      gamma_r <= gamma_nxt;
      delta_r <= delta_nxt;
      len_r <= len_nxt;
    end
  end

  // Evaluate Lambda, x Lambda'(x) and x Omega(x) at the current position
  always_comb begin
    lambda_eval = '0;
    lambda_odd  = '0;
    omega_eval  = '0;
    for (int unsigned i = 0; i < COEF; i++) begin
      lambda_eval ^= lambda_r[i];
      if (i % 2 == 1) begin
        lambda_odd ^= lambda_r[i];
      end
    end
    for (int unsigned k = 0; k < NSYM; k++) begin
      omega_eval ^= omega_r[k];
    end
  end

  assign chien_feed = state_q[ST_CHIEN] && (step_r < STEP_W'(N));
  assign restart = i_clear || i_start;

  igp_rs_forney #(
      .M   (M),
      .POLY(POLY)
  ) u_forney (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(restart),
      .i_valid(chien_feed),
      .i_eval (lambda_eval),
      .i_odd  (lambda_odd),
      .i_omega(omega_eval),
      .o_valid(error_valid),
      .o_error(error_value)
  );

  // Correct the stream and recheck its syndromes
  assign o_cand_valid = error_valid;
  assign o_cand_sym   = i_rx_sym ^ error_value;

  igp_rs_syndrome #(
      .M   (M),
      .POLY(POLY),
      .NSYM(NSYM)
  ) u_recheck (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (restart),
      .i_valid    (error_valid),
      .i_sym      (o_cand_sym),
      .o_syndromes(recheck)
  );

  // Track whether every corrected symbol is 0 or 1
  always_comb begin
    binary_nxt = binary_r;
    if (i_clear) begin
      binary_nxt = 1'b0;
    end else if (i_start) begin
      binary_nxt = 1'b1;
    end else if (o_cand_valid && (o_cand_sym[M-1:1] != '0)) begin
      binary_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      binary_r <= 1'b0;
    end else begin
      binary_r <= binary_nxt;
    end
  end

  assign o_busy = !state_q[ST_IDLE];
  assign o_done = state_q[ST_DONE];
  assign o_pass = state_q[ST_DONE] && (recheck == '0);
  assign o_binary = state_q[ST_DONE] && binary_r;
  // Exactly one state bit set
  assign state_onehot = (state_q != '0) && ((state_q & (state_q - state_t'(1'b1))) == '0);
  assign o_fsm_err = !state_onehot;

  // Assertions, each one expression so that formal tools read them
  a_state_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_onehot);

  // A clear zeroes the syndromes and the key equation terms, checked on the next values
  a_clear_zeroes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_clear || ((queue_nxt == '0) && (window_nxt == '0) && (lambda_nxt == '0) &&
      (b_nxt == '0) && (omega_nxt == '0) && (gamma_nxt == '0) && (delta_nxt == '0) &&
      !binary_nxt));

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) !i_start || state_q[ST_IDLE]);

  // Checks that look back over an edge also ask that the reset was high at that edge,
  // because a reset held low for one edge only has risen again before the assertions run
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_done && $past(
      o_done
  ) && $past(
      i_rst_n
  )));

  a_stream_in_chien :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_cand_valid || state_q[ST_CHIEN]);

  a_binary_with_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_binary || o_done);

  a_erasure_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_start || (i_erasure_count <= ERASE_W'(NSYM)));

`ifndef SYNTHESIS
  // Outputs follow a fixed schedule from the start cycle
  localparam int unsigned DONE_CYCLES = 5 + 3 * NSYM + CHIEN_LAST;
  localparam int unsigned STREAM_FIRST = 4 + 3 * NSYM + FORNEY_LAT;
  localparam int unsigned STREAM_LAST = DONE_CYCLES - 1;

  logic [DONE_CYCLES-1:0] start_history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      start_history_r <= '0;
    end else begin
      start_history_r <= {start_history_r[DONE_CYCLES-2:0], i_start};
    end
  end

  a_busy_schedule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy == (start_history_r != '0));

  a_done_schedule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done == start_history_r[DONE_CYCLES-1]);

  a_stream_schedule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cand_valid == (start_history_r[STREAM_LAST-1:STREAM_FIRST-1] != '0));
`endif

endmodule
