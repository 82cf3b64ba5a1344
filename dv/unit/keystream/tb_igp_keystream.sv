// Keystream generator testbench

module tb_igp_keystream;
  import igp_pkg::*;

  localparam int unsigned STATE_W = KS_INSTANCES * 288;
  localparam int unsigned OUT_W = CHI_RAND_W + REFRESH_W;
  localparam int unsigned MAX_SEEDS = 16;
  localparam int unsigned MAX_STEPS = 512;
  localparam int unsigned LONG_STALL = 400;
  localparam int unsigned SEED_TIMEOUT = 2000;
  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int unsigned MAX_CHECK_CASES = 16;

  // Check case flags from the vector file
  localparam int unsigned CASE_SEEDED = 0;
  localparam int unsigned CASE_FAULT = 1;

  // Ways to reach a seed
  typedef enum int unsigned {
    PLAN_PLAIN,
    PLAN_LONG_STALL,
    PLAN_CLEAR_DRAW,
    PLAN_CLEAR_WARMUP,
    PLAN_RESET_DRAW,
    PLAN_RESEED,
    PLAN_FAST
  } plan_e;

  logic [31:0] params[2];
  logic [31:0] seed_words[MAX_SEEDS*KS_SEED_WORDS];
  logic [STATE_W-1:0] warm_states[MAX_SEEDS];
  logic [OUT_W-1:0] outputs[MAX_SEEDS*(MAX_STEPS+1)];
  int unsigned seed_count;
  int unsigned step_count;
  logic [31:0] check_params[MAX_CHECK_CASES+1];
  logic [STATE_W-1:0] check_states[MAX_CHECK_CASES];
  logic [OUT_W-1:0] check_outputs[MAX_CHECK_CASES];

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic seed = 1'b0;
  logic seed_done;
  logic seeded;
  logic ent_req;
  logic ent_ack = 1'b0;
  logic [31:0] ent_data = '0;
  logic step = 1'b0;
  logic [CHI_RAND_W-1:0] chi_rand;
  logic [REFRESH_W-1:0] refresh;
  logic busy;
  logic check_err;
  logic fsm_err;

  // Values the last clock edge saw
  logic edge_req;
  logic edge_ack;
  logic edge_busy;
  logic edge_step;
  logic edge_clear;
  logic edge_reset;
  logic edge_seeded;
  logic [STATE_W-1:0] edge_state;
  logic [OUT_W-1:0] edge_out;

  // Entropy source
  int unsigned stall_left = 0;
  int unsigned ack_percent = 50;
  bit use_file_words = 1'b0;
  int unsigned file_seed = 0;
  int unsigned words_taken = 0;

  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned cycle_count = 0;
  int unsigned seed_latency = 0;
  int unsigned done_pulses = 0;

  // Keystream check expected from the values each edge sees: a step without a seed or a
  // step whose used bits are all zero sets the flag at that edge, and only reset clears it
  logic expect_err = 1'b0;
  int unsigned check_sets = 0;

  always #5 clk = ~clk;

  igp_keystream u_dut (
      .i_clk      (clk),
      .i_flag_clk (clk),
      .i_rst_n    (rst_n),
      .i_clear    (clear),
      .i_seed     (seed),
      .o_seed_done(seed_done),
      .o_seeded   (seeded),
      .o_ent_req  (ent_req),
      .i_ent_ack  (ent_ack),
      .i_ent_data (ent_data),
      .i_step     (step),
      .o_chi_rand (chi_rand),
      .o_refresh  (refresh),
      .o_busy     (busy),
      .o_check_err(check_err),
      .o_fsm_err  (fsm_err)
  );

  // Stop a hung run
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  function automatic logic [OUT_W-1:0] out_now();
    return {refresh, chi_rand};
  endfunction

  // Answer a request after the inputs of this cycle have settled
  task automatic drive_entropy();
    #1;
    ent_ack  = 1'b0;
    ent_data = '0;
    if (ent_req && !clear && rst_n) begin
      if (stall_left > 0) begin
        stall_left--;
      end else if ($urandom_range(99) < ack_percent) begin
        ent_ack = 1'b1;
        if (use_file_words && (words_taken < KS_SEED_WORDS)) begin
          ent_data = seed_words[file_seed*KS_SEED_WORDS+words_taken];
        end else begin
          ent_data = $urandom();
        end
      end
    end
  endtask

  // One clock cycle: record what the edge sees, then settle on the far side
  task automatic cycle();
    drive_entropy();
    #1;
    edge_req   = ent_req;
    edge_ack   = ent_ack;
    edge_busy  = busy;
    edge_step  = step;
    edge_clear = clear;
    edge_reset = !rst_n;
    edge_seeded = seeded;
    edge_state = u_dut.state_r;
    edge_out   = out_now();
    @(negedge clk);
    if (edge_req && edge_ack && !edge_clear && !edge_reset) begin
      words_taken++;
    end
    if (edge_reset) begin
      expect_err = 1'b0;
    end else begin
      if (!expect_err && edge_step && (!edge_seeded || (edge_out == '0))) begin
        check_sets++;
      end
      expect_err = expect_err || (edge_step && (!edge_seeded || (edge_out == '0)));
    end
    if (rst_n || edge_reset) begin
      check(u_dut.u_flag.state_r == (expect_err ? CODE_BAD : CODE_GOOD), $sformatf(
            "check flag %b, expected %b", u_dut.u_flag.state_r, expect_err ? CODE_BAD : CODE_GOOD));
      check(check_err == expect_err, $sformatf("o_check_err %b, expected %b", check_err,
                                                expect_err));
    end
    if (rst_n) begin
      check(!fsm_err, "control state not one-hot");
    end
    if (seed_done) begin
      done_pulses++;
    end
  endtask

  // Checks after a clear or reset edge
  task automatic check_empty(input string what);
    check(u_dut.state_r == '0, $sformatf("%s: state_r not zero", what));
    check(!ent_req, $sformatf("%s: entropy request still high", what));
    check(!seeded && !busy && !seed_done, $sformatf("%s: seeded, busy or done after it", what));
    check(out_now() == '0, $sformatf("%s: outputs not zero", what));
  endtask

  task automatic pulse_clear(input string what);
    clear = 1'b1;
    cycle();
    clear = 1'b0;
    check_empty(what);
  endtask

  // Stay quiet for a while after an abort
  task automatic check_quiet(input string what);
    int unsigned pulses;
    pulses = done_pulses;
    repeat (20) begin
      step = $urandom_range(1);
      cycle();
      check(!ent_req && !busy && !seeded, $sformatf("%s: generator active after it", what));
      check(u_dut.state_r == '0, $sformatf("%s: state_r changed after it", what));
    end
    check(done_pulses == pulses, $sformatf("%s: seed done after it", what));
    step = 1'b0;
  endtask

  // Start a draw and take words until the abort point
  task automatic start_draw();
    seed = 1'b1;
    step = 1'b0;
    cycle();
    seed = 1'b0;
    check(!seeded, "o_seeded still high after a seed pulse");
    check(busy, "not busy after a seed pulse");
  endtask

  task automatic aborted_draw(input plan_e plan, input int unsigned index);
    int unsigned waited;
    string what;
    what = (plan == PLAN_RESET_DRAW) ? "reset in the draw" :
           (plan == PLAN_CLEAR_DRAW) ? "clear in the draw" : "clear in the warm-up";
    what = $sformatf("%s before seed %0d", what, index);
    use_file_words = 1'b0;
    words_taken = 0;
    stall_left = 0;
    ack_percent = 50;
    start_draw();
    waited = 0;

    // Clear or reset in the middle of the draw, or five cycles into the warm-up
    while (((plan == PLAN_CLEAR_WARMUP) ? (words_taken < KS_SEED_WORDS) : (words_taken < 3)) &&
           (waited < SEED_TIMEOUT)) begin
      step = $urandom_range(1);
      cycle();
      waited++;
    end
    if (plan == PLAN_CLEAR_WARMUP) begin
      repeat (5) begin
        cycle();
        check(busy && !seed_done, "warm-up ended within five cycles of the last word");
      end
    end
    step = 1'b0;
    if (plan == PLAN_RESET_DRAW) begin
      rst_n = 1'b0;
      cycle();
      rst_n = 1'b1;
      check_empty(what);
    end else begin
      pulse_clear(what);
    end
    check_quiet(what);
    $display("%s: aborted after %0d words", what, words_taken);
  endtask

  // Draw one seed from the file and warm up. A quiet seed holds i_step low until the seed is
  // done, as the top level does, and otherwise i_step toggles at random.
  task automatic seed_from_file(input int unsigned index, input plan_e plan, input bit quiet = 1'b0);
    int unsigned waited;
    int unsigned last_word_cycle;
    int unsigned latency;
    int unsigned pulses;
    bit stalled;

    file_seed = index;
    use_file_words = 1'b1;
    words_taken = 0;
    stall_left = 0;
    ack_percent = (plan == PLAN_FAST) ? 100 : 50;
    stalled = 1'b0;
    pulses = done_pulses;
    last_word_cycle = 0;
    start_draw();
    waited = 0;

    // The generator must ignore i_step while busy
    while (!seed_done && (waited < SEED_TIMEOUT + LONG_STALL)) begin
      check(busy, $sformatf("seed %0d: busy fell before the seed was done", index));
      check(!seeded, $sformatf("seed %0d: o_seeded high during the draw", index));
      if ((plan == PLAN_LONG_STALL) && !stalled && (words_taken == 2)) begin
        stall_left = LONG_STALL;
        stalled = 1'b1;
      end
      step = quiet ? 1'b0 : 1'(($urandom_range(1)));
      cycle();
      waited++;
      if ((words_taken == KS_SEED_WORDS) && (last_word_cycle == 0)) begin
        last_word_cycle = cycle_count;
      end
      if (words_taken < KS_SEED_WORDS) begin
        check(!seed_done, $sformatf("seed %0d: done after %0d words", index, words_taken));
      end
      if (stalled && (stall_left > 0)) begin
        check(ent_req && busy, $sformatf("seed %0d: request fell while the ack was withheld", index
              ));
      end
    end
    step = 1'b0;
    check(seed_done, $sformatf("seed %0d: no seed done", index));
    check(done_pulses == pulses + 1, $sformatf(
          "seed %0d: %0d done pulses", index, done_pulses - pulses));
    check(words_taken == KS_SEED_WORDS, $sformatf("seed %0d: %0d words taken", index, words_taken));
    if (stalled) begin
      check(stall_left == 0, $sformatf("seed %0d: seed done with the ack still withheld", index));
    end

    // Warm-up length: the state must be the reference after 1,152 steps
    latency = cycle_count - last_word_cycle;
    if (seed_latency == 0) begin
      seed_latency = latency;
    end
    check((latency >= KS_WARMUP_CYCLES) && (latency <= KS_WARMUP_CYCLES + 2), $sformatf(
          "seed %0d: seed done %0d cycles after the last word, expected %0d to %0d",
          index,
          latency,
          KS_WARMUP_CYCLES,
          KS_WARMUP_CYCLES + 2
          ));
    check(latency == seed_latency, $sformatf(
          "seed %0d: seed done %0d cycles after the last word, %0d for the first seed",
          index,
          latency,
          seed_latency
          ));
    check(u_dut.state_r == warm_states[index], $sformatf(
          "seed %0d: state after the warm-up differs from the reference", index));
    check(out_now() == outputs[index*(step_count+1)], $sformatf(
          "seed %0d: first output %h, expected %h", index, out_now(), outputs[index*(step_count+1)]
          ));
    $display("seed %0d: %0d words, seed done %0d cycles after the last word, %0d cycles in all",
             index, words_taken, latency, waited + 1);

    // Done is a single pulse, and o_seeded follows it
    step = 1'b0;
    cycle();
    check(!seed_done, $sformatf("seed %0d: seed done longer than one cycle", index));
    check(seeded && !busy, $sformatf("seed %0d: not seeded or still busy after seed done", index));
    check(out_now() == outputs[index*(step_count+1)], $sformatf(
          "seed %0d: output moved without a step", index));
  endtask

  // Step at random and compare every output word with the reference
  task automatic run_steps(input int unsigned index, input int unsigned step_percent);
    int unsigned taken;
    int unsigned idle;
    logic [OUT_W-1:0] want;
    taken = 0;
    idle  = 0;
    while (taken < step_count) begin
      step = ($urandom_range(99) < step_percent);
      cycle();
      if (edge_step && !edge_busy) begin
        taken++;
      end else begin
        idle++;
        check(u_dut.state_r == edge_state, $sformatf(
              "seed %0d: state_r changed without a step after %0d steps", index, taken));
      end
      want = outputs[index*(step_count+1)+taken];
      check(out_now() == want, $sformatf(
            "seed %0d step %0d: output %h, expected %h", index, taken, out_now(), want));
      check(seeded && !busy && !ent_req && !seed_done, $sformatf(
            "seed %0d step %0d: generator left the seeded state", index, taken));
      if (errors > 20) begin
        $fatal(1, "too many errors");
      end
    end
    step = 1'b0;
    $display("seed %0d: %0d steps compared with %0d idle cycles between them", index, taken, idle);
  endtask

  // Reset the generator, which alone clears the check flag
  task automatic reset_generator(input string what);
    step  = 1'b0;
    rst_n = 1'b0;
    cycle();
    rst_n = 1'b1;
    check_empty(what);
    check(!check_err, $sformatf("%s: check flag set after reset", what));
  endtask

  // A working generator, seeded and stepped as the top level does it, never sets the check.
  // The model found no step of these seeds with all used bits zero.
  task automatic check_working();
    int unsigned sets;
    sets = check_sets;
    reset_generator("working generator");
    for (int unsigned index = 0; index < seed_count; index++) begin
      seed_from_file(index, (index % 2 == 1) ? PLAN_FAST : PLAN_PLAIN, 1'b1);
      run_steps(index, 50);
      check(!check_err, $sformatf("working generator: check set in seed %0d", index));
      pulse_clear($sformatf("working generator: clear after seed %0d", index));
    end
    check((check_sets == sets) && !check_err, "working generator: check set");
    $display("keystream check: %0d working seeds of %0d steps each, check never set", seed_count,
             step_count);
  endtask

  // Deposit a state and seeded flag in a seeded, idle generator, then take one busy cycle.
  // The model gives the output of the state and whether the check must fail.
  task automatic check_case(input int unsigned index);
    logic seeded_after;
    logic fault;
    string what;
    seeded_after = check_params[index+1][CASE_SEEDED];
    fault = check_params[index+1][CASE_FAULT];
    what = $sformatf("check case %0d (%0s, %0s)", index,
                     seeded_after ? "seeded" : "seeded flag dropped",
                     fault ? "fault" : "no fault");
    reset_generator(what);
    seed_from_file(2, PLAN_FAST, 1'b1);
    check(seeded && !busy && !check_err, $sformatf("%s: generator not ready", what));

    u_dut.state_r  = check_states[index];
    u_dut.seeded_r = seeded_after;
    #1;
    check(out_now() == check_outputs[index], $sformatf(
          "%s: output %h, model %h", what, out_now(), check_outputs[index]));
    check(seeded == seeded_after, $sformatf("%s: o_seeded does not follow the deposit", what));

    // Without a busy cycle the check holds, whatever the state
    repeat (3) begin
      cycle();
      check(!check_err, $sformatf("%s: check set without a busy cycle", what));
    end

    // One busy cycle: the check shows in the next cycle
    step = 1'b1;
    cycle();
    step = 1'b0;
    check(check_err == fault, $sformatf(
          "%s: check %b in the cycle after the busy cycle", what, check_err));
    repeat (5) begin
      cycle();
      check(check_err == fault, $sformatf("%s: check did not hold", what));
    end

    // Only reset clears a set flag: a clear and a new seed keep it
    if (fault) begin
      pulse_clear(what);
      check(check_err, $sformatf("%s: check cleared by a clear", what));
      seed_from_file(3, PLAN_FAST, 1'b1);
      check(check_err, $sformatf("%s: check cleared by a new seed", what));
    end
    $display("%s: passed", what);
  endtask

  initial begin
    plan_e plans  [MAX_SEEDS];
    string prefix;
    if (!$value$plusargs("vectors=%s", prefix)) begin
      $fatal(1, "missing +vectors=FOLDER");
    end
    $readmemh({prefix, "/params.hex"}, params);
    seed_count = params[0];
    step_count = params[1];
    if ((seed_count < 8) || (seed_count > MAX_SEEDS) || (step_count > MAX_STEPS) ||
        (step_count == 0)) begin
      $fatal(1, "params.hex: %0d seeds of %0d steps is out of range", seed_count, step_count);
    end
    $readmemh({prefix, "/seed_words.hex"}, seed_words);
    $readmemh({prefix, "/states.hex"}, warm_states);
    $readmemh({prefix, "/outputs.hex"}, outputs);
    $readmemh({prefix, "/check_params.hex"}, check_params);
    $readmemh({prefix, "/check_states.hex"}, check_states);
    $readmemh({prefix, "/check_outputs.hex"}, check_outputs);
    if ((check_params[0] == 0) || (check_params[0] > MAX_CHECK_CASES)) begin
      $fatal(1, "check_params.hex: %0d check cases is out of range", check_params[0]);
    end

    plans = '{default: PLAN_PLAIN};
    plans[0] = PLAN_CLEAR_DRAW;
    plans[1] = PLAN_LONG_STALL;
    plans[2] = PLAN_CLEAR_WARMUP;
    plans[3] = PLAN_RESEED;
    plans[4] = PLAN_FAST;
    plans[5] = PLAN_RESET_DRAW;

    // Out of reset: empty and quiet
    repeat (3) cycle();
    rst_n = 1'b1;
    cycle();
    check_empty("reset");
    check_quiet("reset");

    for (int unsigned index = 0; index < seed_count; index++) begin
      if (plans[index] inside {PLAN_CLEAR_DRAW, PLAN_CLEAR_WARMUP, PLAN_RESET_DRAW}) begin
        aborted_draw(plans[index], index);
      end else if ((index > 0) && (plans[index] != PLAN_RESEED) && (plans[index] != PLAN_FAST)) begin
        pulse_clear($sformatf("clear before seed %0d", index));
      end
      seed_from_file(index, plans[index]);
      run_steps(index, (index == 6) ? 100 : 50);
    end

    // A final clear leaves nothing behind
    pulse_clear("final clear");
    check_quiet("final clear");
    $display("keystream check: set %0d times in the runs above, each expected", check_sets);

    // Keystream check: a working generator never sets it, and each deposit gives the
    // model's result
    check_working();
    for (int unsigned index = 0; index < check_params[0]; index++) begin
      check_case(index);
    end

    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d of %0d checks failed", errors, checks);
    end
    $display("TEST PASSED: %0d checks, seed done %0d cycles after the last word", checks,
             seed_latency);
    $finish;
  end

endmodule
