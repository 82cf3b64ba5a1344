// Decoder pair testbench

`define FLIP_DUT u_dut

module tb_igp_dec_pair;

  localparam int unsigned N = igp_pkg::RS_N;
  localparam int unsigned M = igp_pkg::RM_M;
  localparam int unsigned POINTS = 1 << M;
  localparam int unsigned SYMBOL_W = igp_pkg::GF_M;
  localparam int unsigned MARGIN_BITS = igp_pkg::MARGIN_W;
  localparam int unsigned TRIALS = igp_pkg::GMD_TRIALS;
  localparam int unsigned PASS_W = igp_pkg::GC_LEVELS * TRIALS;
  localparam int unsigned INDEX_W = igp_pkg::SYM_INDEX_W;
  localparam int unsigned FEED_INDEX_W = igp_pkg::FEED_INDEX_W;
  localparam int unsigned FEEDS = igp_pkg::GC_LEVELS * N;
  localparam int unsigned MAX_WORDS = 256;
  localparam int unsigned MAX_CYCLES = 4096;
  localparam int unsigned SNAPSHOT_STEP = 16;
  localparam int unsigned MAX_SNAPSHOTS = MAX_CYCLES / SNAPSHOT_STEP;
  localparam int unsigned MAX_RUNS = 65536;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned TAIL_CYCLES = 6;
  localparam int unsigned CLEAR_CYCLES = 4;
  localparam int unsigned HANG_CYCLES = 600;
  localparam int SILENT_WINDOW = 4;
  localparam int unsigned CAND_W = SYMBOL_W + 1;
  localparam int unsigned GMD_FLAGS_W = 4 + PASS_W;
  localparam int unsigned TRACE_W = 3 + SYMBOL_W + MARGIN_BITS + 1 + GMD_FLAGS_W + CAND_W;
  localparam int unsigned INPUTS_W = 3 + FEED_INDEX_W + INDEX_W + 1 + 3 * POINTS;
  localparam int unsigned SHOWN_CASES = 20;
  localparam int DELAY = igp_pkg::PAIR_DELAY;
  localparam string STATE_REGISTER = "u_gmd_a.u_state.state_r";
  localparam int NEVER = -1000;
  // The rebuild's 47 lanes fill two Keccak blocks before the last, so its reads pause twice
  localparam int unsigned MIN_PAUSES = 2;

  `include "flip_targets.svh"

  // Clocks and pair ports
  logic                      clk;
  logic                      rst_n;
  logic                      rm_clk;
  logic                      gmd_clk;
  logic                      rm_enable;
  logic                      gmd_enable;
  logic                      clear;
  logic                      feed_valid;
  logic [        POINTS-1:0] feed_y;
  logic [      2*POINTS-1:0] feed_cls;
  logic [  FEED_INDEX_W-1:0] feed_index;
  logic                      feed_ready;
  logic                      gmd_start;
  logic [       INDEX_W-1:0] cand_index;
  logic                      cand_read;
  logic [      SYMBOL_W-1:0] cand_symbol;
  logic                      cand_bit;
  logic                      rm_busy;
  logic                      gmd_busy;
  logic                      pass_done;
  logic                      level_done;
  logic                      gmd_done;
  logic                      gmd_fail;
  logic [        PASS_W-1:0] trial_pass;
  logic                      rm_clk_req;
  logic                      gmd_clk_req;
  logic                      lockstep_err;
  logic                      rm_fsm_err;
  logic                      gmd_fsm_err;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Gate the decoder clocks as the top level does
  assign rm_enable  = rm_clk_req | feed_valid | clear | !rst_n;
  assign gmd_enable = gmd_clk_req | gmd_start | cand_read | clear | !rst_n;

  igp_cg u_rm_cg (
      .i_clk    (clk),
      .i_en     (rm_enable),
      .i_test_en(1'b0),
      .o_clk    (rm_clk)
  );

  igp_cg u_gmd_cg (
      .i_clk    (clk),
      .i_en     (gmd_enable),
      .i_test_en(1'b0),
      .o_clk    (gmd_clk)
  );

  igp_dec_pair u_dut (
      .i_rm_clk      (rm_clk),
      .i_gmd_clk     (gmd_clk),
      .i_flag_clk    (clk),
      .i_rst_n       (rst_n),
      .i_clear       (clear),
      .i_feed_valid  (feed_valid),
      .i_feed_y      (feed_y),
      .i_feed_cls    (feed_cls),
      .i_feed_index  (feed_index),
      .o_feed_ready  (feed_ready),
      .i_gmd_start   (gmd_start),
      .i_cand_index  (cand_index),
      .i_cand_read   (cand_read),
      .o_cand_symbol (cand_symbol),
      .o_cand_bit    (cand_bit),
      .o_rm_busy     (rm_busy),
      .o_gmd_busy    (gmd_busy),
      .o_pass_done   (pass_done),
      .o_level_done  (level_done),
      .o_gmd_done    (gmd_done),
      .o_gmd_fail    (gmd_fail),
      .o_trial_pass  (trial_pass),
      .o_rm_clk_req  (rm_clk_req),
      .o_gmd_clk_req (gmd_clk_req),
      .o_lockstep_err(lockstep_err),
      .o_rm_fsm_err  (rm_fsm_err),
      .o_gmd_fsm_err (gmd_fsm_err)
  );

  // Words and the model's decode of each, level 1 then level 2
  int unsigned            num_words;
  logic [     POINTS-1:0] word_y           [MAX_WORDS][N];
  logic [   2*POINTS-1:0] word_cls         [MAX_WORDS][N];
  logic [   SYMBOL_W-1:0] word_symbol      [MAX_WORDS][FEEDS];
  logic [MARGIN_BITS-1:0] word_margin      [MAX_WORDS][FEEDS];
  logic [     PASS_W-1:0] word_pass        [MAX_WORDS];
  logic                   word_fail        [MAX_WORDS];
  logic [   SYMBOL_W-1:0] word_decoded     [MAX_WORDS][N];
  logic                   word_decoded_bit [MAX_WORDS][N];
  int unsigned            word_gap         [MAX_WORDS][FEEDS];
  int unsigned            word_spacing     [MAX_WORDS][N];
  int unsigned            word_rate        [MAX_WORDS];

  // Fault-free trace of the current word
  logic [TRACE_W-1:0] trace[MAX_CYCLES];
  int ref_length;
  int ref_first_feed;
  int ref_done;
  int ref_last_read;
  int ref_first_read;
  bit gmd_stopped[MAX_CYCLES];
  int first_change[FLIP_ELEMENTS];
  int scope_first[FLIP_SCOPES];
  int scope_last[FLIP_SCOPES];
  logic [FLIP_ELEMENT_MAX-1:0] previous[FLIP_ELEMENTS];

  // Fault-free state at every SNAPSHOT_STEP-th falling edge. A faulted run starts from the
  // snapshot before its flip instead of replaying the decode from reset.
  logic [FLIP_ELEMENT_MAX-1:0] snapshot[MAX_SNAPSHOTS][FLIP_ELEMENTS];
  int snapshots;
  int snap_drive[MAX_SNAPSHOTS];
  int snap_count[MAX_SNAPSHOTS];
  int snap_symbol[MAX_SNAPSHOTS];
  bit snap_taken[MAX_SNAPSHOTS];
  logic [INPUTS_W-1:0] snap_inputs[MAX_SNAPSHOTS];

  // Run state, shared by the driver, the monitor and the flip process
  bit run_active;
  bit recording;
  bit track_use;
  bit stop_run;
  bit hung;
  bit fault_armed;
  bit faulted;
  int current_word;
  int sample;
  int flip_cycle;
  int flip_register;
  int flip_bit_index;
  int flip_partner_register;
  int first_diff;
  int error_at;
  int converged_at;
  int rm_outputs_seen;
  int pass_seen;
  int level_seen;
  int done_seen;
  logic [TRACE_W-1:0] diff_expected;
  logic [TRACE_W-1:0] diff_seen;

  // Directed deposits of a whole value, and copy A's GMD flags as the block takes them at
  // the rising edge
  bit flip_deposit;
  logic [FLIP_ELEMENT_MAX-1:0] deposit_value;
  logic [GMD_FLAGS_W-1:0] edge_flags;
  int state_register;
  logic [FLIP_ELEMENT_MAX-1:0] done_state;

  // Last cycle of each clock request term in the fault-free run
  int rm_history_at;
  int rm_live_at;
  int rm_feed_at;
  int gmd_history_at;
  int gmd_live_at;
  int gmd_input_at;
  bit rm_was_idle;
  bit gmd_was_idle;

  // Results
  int errors;
  int checks;
  int runs;
  int detected;
  int masked;
  int silent;
  int double_runs;
  int double_detected;
  int double_silent;
  int converged;
  int after_done;
  int latency_flip_max;
  int latency_diff_max;
  int shown;
  int register_runs[FLIP_REGISTERS];
  int register_detected[FLIP_REGISTERS];
  int register_silent[FLIP_REGISTERS];
  int bit_base[FLIP_REGISTERS];
  bit bit_hit[FLIP_BITS];
  int silent_fd;
  int idle_rm_cycles;
  int idle_rm_gaps;
  int idle_gmd_cycles;
  int idle_gmd_gaps;
  int idle_request_high;
  int pause_runs;
  int pause_detected;
  int pause_masked;
  int pause_escaped;
  int pause_latency_max;
  int pause_rate_words[int];

  task automatic fail(string text);
    errors++;
    $error("pair: %s", text);
  endtask

  task automatic check(string what, int got, int expected);
    checks++;
    if (got !== expected) begin
      fail($sformatf("word %0d %s: got %0h, expected %0h", current_word, what, got, expected));
    end
  endtask

  // Copy A outputs in the cycles in which the block uses them
  function automatic logic [TRACE_W-1:0] used_outputs();
    logic sym_valid;
    sym_valid = u_dut.u_rm_a.o_sym_valid;
    return {
      feed_ready,
      rm_busy,
      sym_valid,
      sym_valid ? {u_dut.u_rm_a.o_sym, u_dut.u_rm_a.o_margin} : {(SYMBOL_W + MARGIN_BITS) {1'b0}},
      pass_done,
      gmd_flags(),
      cand_read ? {cand_symbol, cand_bit} : {CAND_W{1'b0}}
    };
  endfunction

  // Copy A's GMD flags, placed as in used_outputs
  function automatic logic [GMD_FLAGS_W-1:0] gmd_flags();
    return {gmd_busy, level_done, gmd_done, gmd_done ? {gmd_fail, trial_pass} : {(1 + PASS_W) {1'b0}}};
  endfunction

  // A term holds its request for DELAY cycles after copy A's busy or done (busy history),
  // for DELAY - 1 after a feed, start or read (the delay registers hold it from the cycle
  // of the transfer on), and for none after copy B's busy or a symbol valid
  task automatic check_idle_requests();
    bit rm_idle;
    bit gmd_idle;
    string text;

    // Note the last cycle of each term
    if (rm_busy) rm_history_at = sample;
    if (u_dut.u_rm_b.o_busy) rm_live_at = sample;
    if (feed_valid) rm_feed_at = sample;
    if (gmd_busy || gmd_done) gmd_history_at = sample;
    if (u_dut.u_gmd_b.o_busy || u_dut.u_rm_a.o_sym_valid || u_dut.u_rm_b.o_sym_valid) gmd_live_at = sample;
    if (gmd_start || cand_read) gmd_input_at = sample;

    rm_idle = sample > rm_history_at + DELAY && sample > rm_live_at && sample > rm_feed_at + DELAY - 1;
    gmd_idle = sample > gmd_history_at + DELAY && sample > gmd_live_at && sample > gmd_input_at + DELAY - 1;

    // Check both requests low in idle
    if (rm_idle) begin
      idle_rm_cycles++;
      if (!rm_was_idle) idle_rm_gaps++;
      if (rm_clk_req) begin
        idle_request_high++;
        text = $sformatf("word %0d cycle %0d: RM clock request high in idle, copy A busy last in %0d, copy B in %0d, feed in %0d",
                         current_word, sample, rm_history_at, rm_live_at, rm_feed_at);
        if (idle_request_high <= SHOWN_CASES) fail(text);
      end
    end
    if (gmd_idle) begin
      idle_gmd_cycles++;
      if (!gmd_was_idle) idle_gmd_gaps++;
      if (gmd_clk_req) begin
        idle_request_high++;
        text = $sformatf("word %0d cycle %0d: GMD clock request high in idle, copy A busy or done last in %0d, copy B busy or a symbol in %0d, start or read in %0d",
                         current_word, sample, gmd_history_at, gmd_live_at, gmd_input_at);
        if (idle_request_high <= SHOWN_CASES) fail(text);
      end
    end
    rm_was_idle = rm_idle;
    gmd_was_idle = gmd_idle;
  endtask

  // Check that each gate is requested while either copy of its side is busy, in the
  // faulted runs too, where one copy can be busy alone
  always @(posedge clk) begin
    if (rst_n && (u_dut.u_gmd_a.o_busy || u_dut.u_gmd_b.o_busy) && !gmd_clk_req) begin
      fail("GMD clock request low while a GMD copy is busy");
    end
    if (rst_n && (u_dut.u_rm_a.o_busy || u_dut.u_rm_b.o_busy) && !rm_clk_req) begin
      fail("RM clock request low while an RM copy is busy");
    end
  end

  // A fault-free run never sets the lockstep error, and only reset clears it
  a_no_error_without_fault :
  assert property (@(posedge clk) disable iff (!rst_n) !fault_armed |-> !lockstep_err);

  a_cleared_by_reset_only :
  assert property (@(posedge clk) $fell(lockstep_err) |-> !$past(rst_n));

  a_no_fsm_error_without_fault :
  assert property (@(posedge clk) disable iff (!rst_n) !fault_armed |-> !(rm_fsm_err || gmd_fsm_err));

  // Driver steps of one decode: the encoder and the dispatcher
  typedef enum int {
    D_RESET,
    D_CLEAR,
    D_SETTLE,
    D_START,
    D_GAP,
    D_FEED,
    D_WAIT_LEVEL,
    D_WAIT_DONE,
    D_INDEX,
    D_READ,
    D_TAIL,
    D_CLEAR_END,
    D_END
  } drive_e;

  drive_e drive;
  int     count;
  int     symbol;
  bit     taken;
  bit     restore_check;
  int     restore_from;
  bit     lockstep_seen;
  bit     rst_n_seen;
  bit     run_request;
  bit     run_finished;

  task automatic idle_inputs();
    clear = 1'b0;
    feed_valid = 1'b0;
    feed_y = '0;
    feed_cls = '0;
    feed_index = '0;
    gmd_start = 1'b0;
    cand_index = '0;
    cand_read = 1'b0;
  endtask

  function automatic logic [INPUTS_W-1:0] inputs_now();
    return {clear, feed_valid, gmd_start, feed_index, cand_read, cand_index, feed_y, feed_cls};
  endfunction

  task automatic take_snapshot(int k);
    for (int r = 0; r < FLIP_REGISTERS; r++) begin
      for (int e = 0; e < flip_bits[r] / flip_width[r]; e++) begin
        snapshot[k][flip_first[r] + e] = element_value(r, e);
      end
    end
    snap_drive[k] = int'(drive);
    snap_count[k] = count;
    snap_symbol[k] = symbol;
    snap_taken[k] = taken;
    snap_inputs[k] = inputs_now();
  endtask

  task automatic restore_snapshot(int k);
    for (int r = 0; r < FLIP_REGISTERS; r++) begin
      for (int e = 0; e < flip_bits[r] / flip_width[r]; e++) begin
        element_write(r, e, snapshot[k][flip_first[r] + e]);
      end
    end
    drive = drive_e'(snap_drive[k]);
    count = snap_count[k];
    symbol = snap_symbol[k];
    taken = snap_taken[k];
    {clear, feed_valid, gmd_start, feed_index, cand_read, cand_index, feed_y, feed_cls} = snap_inputs[k];
  endtask

  function automatic bit matches_snapshot(int k);
    if (snap_drive[k] != int'(drive) || snap_count[k] != count || snap_symbol[k] != symbol ||
        snap_taken[k] != taken || snap_inputs[k] != inputs_now()) begin
      return 1'b0;
    end
    for (int r = 0; r < FLIP_REGISTERS; r++) begin
      for (int e = 0; e < flip_bits[r] / flip_width[r]; e++) begin
        if (snapshot[k][flip_first[r] + e] != element_value(r, e)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Flip, sample and drive in one process at every falling edge, so that their order is
  // the same in both simulators. Verilator runs several times slower when a process with
  // delays writes the design's registers.
  always @(negedge clk) begin
    logic [TRACE_W-1:0] outputs;
    logic [FLIP_ELEMENT_MAX-1:0] value;
    int limit;

    if (run_request && !run_active) begin
      run_active = 1'b1;
      rst_n = 1'b0;
      idle_inputs();
      drive = D_RESET;
      count = RESET_CYCLES;
      sample = -RESET_CYCLES;
      taken = 1'b0;
      fault_armed = 1'b0;
    end

    if (run_active) begin

      // Flip the target in its cycle
      if (faulted && !fault_armed && sample == flip_cycle) begin
        if (flip_deposit) element_write(flip_register, 0, deposit_value);
        else flip_bit(flip_register, flip_bit_index);
        if (flip_partner_register >= 0) flip_bit(flip_partner_register, flip_bit_index);
        fault_armed = 1'b1;
      end

      // The flag falls only in reset
      if (lockstep_seen && !lockstep_err && rst_n_seen) begin
        fail($sformatf("lockstep error cleared without reset in cycle %0d", sample));
      end
      lockstep_seen = lockstep_err;
      rst_n_seen = rst_n;

      // The units' own assertions run again once a fault-free run is out of reset
      if (recording && sample == 0) $asserton(0, u_dut);

      // Sample and compare copy A's outputs
      if (sample >= 0) begin
        outputs = used_outputs();
        if (drive == D_FEED && taken && ref_first_feed < 0 && recording) ref_first_feed = sample;
        if (recording) begin
          if (sample < MAX_CYCLES) trace[sample] = outputs;

          // The rising edge probe must see what the falling edge sampled before it
          if (sample > 0 && sample <= MAX_CYCLES && edge_flags != trace[sample-1][CAND_W+:GMD_FLAGS_W]) begin
            fail($sformatf("GMD flags %h at the rising edge after cycle %0d, %h sampled", edge_flags, sample - 1,
                           trace[sample-1][CAND_W+:GMD_FLAGS_W]));
          end
          if (gmd_done) ref_done = sample;
          if (cand_read) ref_last_read = sample;
          if (cand_read && ref_first_read < 0) ref_first_read = sample;
          check_idle_requests();
          if (u_dut.u_rm_a.o_sym_valid) begin
            if (rm_outputs_seen < FEEDS) begin
              check($sformatf("RM symbol %0d", rm_outputs_seen), u_dut.u_rm_a.o_sym,
                    word_symbol[current_word][rm_outputs_seen]);
              check($sformatf("RM margin %0d", rm_outputs_seen), u_dut.u_rm_a.o_margin,
                    word_margin[current_word][rm_outputs_seen]);
            end
            rm_outputs_seen++;
          end
          if (pass_done) begin
            pass_seen++;
            check("level-1 pass pulse after the last level-1 transfer",
                  int'(taken && feed_index == FEED_INDEX_W'(N - 1) && rm_outputs_seen < N), 1);
          end
          if (level_done) begin
            level_seen++;
            check("RM symbols before the level-1 done", rm_outputs_seen, N);
          end
          if (gmd_done) begin
            done_seen++;
            done_state = element_value(state_register, 0);
            check("trial pass flags", trial_pass, word_pass[current_word]);
            check("decode failure", gmd_fail, word_fail[current_word]);
          end
          if (cand_read) begin
            check($sformatf("decoded symbol %0d", cand_index), cand_symbol,
                  word_decoded[current_word][cand_index]);
            check($sformatf("decoded bit %0d", cand_index), cand_bit,
                  word_decoded_bit[current_word][cand_index]);
          end
          if (lockstep_err) fail($sformatf("lockstep error in the fault-free run at cycle %0d", sample));

          // Note when each element first changes and when each instance works, from the first
          // feed transfer up to the closing clear
          if (track_use) begin
            for (int r = 0; r < FLIP_REGISTERS; r++) begin
              for (int e = 0; e < flip_bits[r] / flip_width[r]; e++) begin
                value = element_value(r, e);
                if (ref_first_feed >= 0 && drive != D_CLEAR_END && drive != D_END &&
                    value != previous[flip_first[r] + e]) begin
                  if (first_change[flip_first[r] + e] < 0) first_change[flip_first[r] + e] = sample;
                  if (scope_first[flip_scope[r]] < 0) scope_first[flip_scope[r]] = sample;
                  scope_last[flip_scope[r]] = sample;
                end
                previous[flip_first[r] + e] = value;
              end
            end
          end
        end else if (faulted) begin

          // Take a GMD flag that the block saw at the last rising edge as a difference of the
          // cycle before. A flip on the falling edge can open the clock and be gone again
          // by this sample, and the lockstep error would then have no difference to time.
          if (first_diff < 0 && sample > flip_cycle && sample > 0 && sample <= ref_length &&
              edge_flags != trace[sample-1][CAND_W+:GMD_FLAGS_W]) begin
            first_diff = sample - 1;
            diff_expected = trace[sample-1];
            diff_seen = trace[sample-1];
            diff_seen[CAND_W+:GMD_FLAGS_W] = edge_flags;
          end
          if (first_diff < 0 && (sample >= ref_length || outputs != trace[sample])) begin
            first_diff = sample;
            diff_expected = sample < ref_length ? trace[sample] : '0;
            diff_seen = outputs;
          end
          if (first_diff >= 0 && error_at < 0 && sample >= first_diff + SILENT_WINDOW && !lockstep_err) begin
            stop_run = 1'b1;
          end

          // Close a detected run with a clear, which must leave the error set
          if (lockstep_err && error_at < 0) begin
            error_at = sample;
            idle_inputs();
            drive = D_TAIL;
            count = 1;
          end
        end
      end

      // Next inputs. A symbol moves at the next rising edge when ready is high now.
      limit = recording ? MAX_CYCLES - 400 : ref_done + HANG_CYCLES;
      case (drive)
        D_RESET: begin
          count--;
          if (count == 0) begin
            rst_n = 1'b1;
            clear = 1'b1;
            drive = D_CLEAR;
          end
        end
        D_CLEAR: begin
          clear = 1'b0;
          count = 2;
          drive = D_SETTLE;
        end
        D_SETTLE: begin
          count--;
          if (count == 0) begin
            gmd_start = 1'b1;
            drive = D_START;
          end
        end
        D_START: begin
          gmd_start = 1'b0;
          symbol = 0;
          count = word_gap[current_word][0];
          drive = D_GAP;
        end
        D_GAP, D_FEED: begin
          if (drive == D_FEED && taken) begin
            feed_valid = 1'b0;
            feed_y = '0;
            feed_cls = '0;
            symbol++;
            count = symbol < FEEDS ? word_gap[current_word][symbol] : 0;
            drive = symbol == N ? D_WAIT_LEVEL : symbol < FEEDS ? D_GAP : D_WAIT_DONE;
          end
          if (drive == D_GAP) begin
            if (count == 0) begin
              feed_valid = 1'b1;
              feed_y = word_y[current_word][symbol%N];
              feed_cls = word_cls[current_word][symbol%N];
              feed_index = FEED_INDEX_W'(symbol);
              cand_index = INDEX_W'(symbol % N);
              drive = D_FEED;
            end else begin
              count--;
            end
          end
          taken = drive == D_FEED && feed_ready;
        end
        // Hold the level-2 blocks until the level-1 done, as the encoder does, with the
        // first level-2 index already shown
        D_WAIT_LEVEL: begin
          feed_index = FEED_INDEX_W'(N);
          cand_index = '0;
          if (level_done) begin
            drive = D_GAP;
          end else if (sample > limit) begin
            hung = 1'b1;
            stop_run = 1'b1;
          end
        end
        D_WAIT_DONE: begin
          if (gmd_done) begin
            symbol = 0;
            cand_index = '0;
            count = word_spacing[current_word][0] - 1;
            drive = D_INDEX;
          end else if (sample > limit) begin
            hung = 1'b1;
            stop_run = 1'b1;
          end
        end
        D_INDEX: begin
          if (count <= 1) begin
            cand_read = 1'b1;
            drive = D_READ;
          end else begin
            count--;
          end
        end
        D_READ: begin
          cand_read = 1'b0;
          symbol++;
          if (symbol < N) begin
            cand_index = INDEX_W'(symbol);
            count = word_spacing[current_word][symbol] - 1;
            drive = D_INDEX;
          end else begin
            cand_index = '0;
            count = TAIL_CYCLES;
            drive = D_TAIL;
          end
        end
        D_TAIL: begin
          count--;
          if (count == 0) begin
            clear = 1'b1;
            drive = D_CLEAR_END;
            count = CLEAR_CYCLES;
          end
        end
        D_CLEAR_END: begin
          clear = 1'b0;
          count--;
          if (count == 0) drive = D_END;
        end
        default: begin
          stop_run = 1'b1;
        end
      endcase

      // Jump from reset to the snapshot before the flip
      if (drive == D_CLEAR && sample == -1 && restore_from > 0) begin
        restore_snapshot(restore_from);
        sample = restore_from * SNAPSHOT_STEP - 1;
      end

      // Keep the fault-free state, or stop a faulted run whose state is back on the fault-free path
      if ((sample + 1) % SNAPSHOT_STEP == 0 && sample >= 0) begin
        if (recording && !stop_run && (sample + 1) / SNAPSHOT_STEP < MAX_SNAPSHOTS) begin
          take_snapshot((sample + 1) / SNAPSHOT_STEP);
          snapshots = (sample + 1) / SNAPSHOT_STEP + 1;
        end else if (faulted && fault_armed && !restore_check && first_diff < 0 && error_at < 0 &&
                     (sample + 1) / SNAPSHOT_STEP < snapshots && !stop_run) begin
          if (matches_snapshot((sample + 1) / SNAPSHOT_STEP)) begin
            converged_at = sample + 1;
            stop_run = 1'b1;
          end
        end
      end

      if (stop_run) begin
        idle_inputs();
        run_active = 1'b0;
        run_request = 1'b0;
        run_finished = 1'b1;
      end
      sample++;
    end
  end

  // One decode from reset, fault-free or with the flip set up by the caller
  task automatic run_word(int w);
    stop_run = 1'b0;
    hung = 1'b0;
    first_diff = -1;
    error_at = -1;
    converged_at = -1;
    current_word = w;
    run_finished = 1'b0;
    run_request = 1'b1;
    wait (run_finished);
  endtask

  task automatic fault_free(int w, bit track);
    recording = 1'b1;
    faulted = 1'b0;
    track_use = track;
    ref_first_feed = -1;
    ref_done = -1;
    ref_last_read = -1;
    ref_first_read = -1;
    rm_history_at = NEVER;
    rm_live_at = NEVER;
    rm_feed_at = NEVER;
    gmd_history_at = NEVER;
    gmd_live_at = NEVER;
    gmd_input_at = NEVER;
    rm_was_idle = 1'b0;
    gmd_was_idle = 1'b0;
    done_state = '0;
    rm_outputs_seen = 0;
    pass_seen = 0;
    level_seen = 0;
    done_seen = 0;
    snapshots = 0;
    restore_from = 0;
    for (int e = 0; e < FLIP_ELEMENTS; e++) begin
      first_change[e] = -1;
      previous[e] = '0;
    end
    for (int i = 0; i < FLIP_SCOPES; i++) begin
      scope_first[i] = -1;
      scope_last[i] = -1;
    end
    run_word(w);
    ref_length = sample;
    recording = 1'b0;
    check("RM symbols", rm_outputs_seen, FEEDS);
    check("level-1 pass pulses", pass_seen, 1);
    check("level-1 done pulses", level_seen, 1);
    check("done pulses", done_seen, 1);
    if (hung || ref_first_feed < 0 || ref_last_read < 0) fail("fault-free run did not finish");
  endtask

  // Draw the flip cycle, from the target's still-used cycles when asked
  function automatic int draw_cycle(int target, int position, bit used);
    int low;
    int high;
    int element;
    int scope;
    low = ref_first_feed;
    high = ref_last_read;
    if (used) begin
      element = flip_first[target] + position / flip_width[target];
      scope = flip_scope[target];
      if (first_change[element] >= 0) begin
        if (first_change[element] <= high) low = first_change[element];
      end else if (scope_first[scope] >= 0 && scope_first[scope] <= high && scope_last[scope] >= low) begin
        if (scope_first[scope] > low) low = scope_first[scope];
        if (scope_last[scope] < high) high = scope_last[scope];
      end
    end else if ($urandom_range(4) == 0) begin
      low = ref_done;
    end
    return $urandom_range(high, low);
  endfunction

  // A run is detected when the lockstep error comes within SILENT_WINDOW cycles of the
  // first output difference, and masked when no output differs
  function automatic bit run_detected();
    return error_at >= 0 && (first_diff < 0 || error_at <= first_diff + SILENT_WINDOW);
  endfunction

  task automatic faulted_run(int w, int target, int position, int cycle, int partner);
    int latency;
    string text;

    // The units' own assertions would stop the simulation on the injected fault
    $assertoff(0, u_dut);
    restore_from = cycle / SNAPSHOT_STEP;
    if (restore_from >= snapshots) restore_from = snapshots - 1;
    faulted = 1'b1;
    flip_register = target;
    flip_bit_index = position;
    flip_cycle = cycle;
    flip_partner_register = partner;
    run_word(w);
    faulted = 1'b0;

    if (error_at >= 0 && !lockstep_err) fail($sformatf("lockstep error of word %0d gone after the clear", w));

    if (partner >= 0) begin
      double_runs++;
      if (run_detected()) begin
        double_detected++;
      end else if (first_diff >= 0) begin
        double_silent++;
      end
      return;
    end
    runs++;
    register_runs[target]++;
    bit_hit[bit_base[target] + position] = 1'b1;
    if (cycle > ref_done) after_done++;

    if (run_detected()) begin
      detected++;
      register_detected[target]++;
      latency = error_at - cycle;
      if (latency > latency_flip_max) latency_flip_max = latency;
      if (first_diff >= 0 && error_at - first_diff > latency_diff_max) begin
        latency_diff_max = error_at - first_diff;
      end
    end else if (first_diff < 0) begin
      masked++;
      if (converged_at >= 0) converged++;
    end else begin
      silent++;
      register_silent[target]++;
      text = $sformatf(
          "silent: word %0d, flip of %s bit %0d in cycle %0d, first difference in cycle %0d, expected %h, seen %h, lockstep error %0d",
          w, flip_name[target], position, cycle, first_diff, diff_expected, diff_seen, error_at);
      $fdisplay(silent_fd, "%s", text);
      if (shown < SHOWN_CASES) begin
        $display("pair: %s", text);
        shown++;
      end
    end
  endtask

  // Deposit copy A's GMD done in the read pauses, as a flip of the done bit and as the
  // whole done state
  task automatic pause_deposits(int w);
    int pause_start[$];
    int pause_end[$];
    int cycles[$];
    int done_bit;
    int cycle;
    string text;

    // Find the stopped GMD clock cycles between reads
    for (int s = ref_first_read + 1; s < ref_last_read && s < MAX_CYCLES; s++) begin
      if (gmd_stopped[s] && !gmd_stopped[s-1]) pause_start.push_back(s);
      if (gmd_stopped[s] && !gmd_stopped[s+1]) pause_end.push_back(s);
    end
    if (pause_start.size() < MIN_PAUSES || pause_start.size() != pause_end.size()) begin
      fail($sformatf("word %0d has %0d pauses between candidate reads, at least %0d are needed", w,
                     pause_start.size(), MIN_PAUSES));
      return;
    end

    // Take the done state of the fault-free run
    done_bit = -1;
    for (int b = 0; b < flip_bits[state_register]; b++) if (done_state[b]) done_bit = b;
    if (done_state == '0 || (done_state & (done_state - 1)) != '0) begin
      fail($sformatf("word %0d: GMD done state %0h is not one-hot", w, done_state));
      return;
    end

    // Hit each pause in its first, middle and last stopped cycle
    $assertoff(0, u_dut);
    for (int p = 0; p < pause_start.size(); p++) begin
      cycles = '{pause_start[p], (pause_start[p] + pause_end[p]) / 2, pause_end[p]};
      foreach (cycles[c]) begin
        for (int variant = 0; variant < 2; variant++) begin
          cycle = cycles[c];
          restore_from = cycle / SNAPSHOT_STEP;
          if (restore_from >= snapshots) restore_from = snapshots - 1;
          faulted = 1'b1;
          flip_deposit = variant == 1;
          deposit_value = done_state;
          flip_register = state_register;
          flip_bit_index = done_bit;
          flip_cycle = cycle;
          flip_partner_register = -1;
          run_word(w);
          faulted = 1'b0;
          flip_deposit = 1'b0;

          // Judge the run as a campaign run
          pause_runs++;
          if (error_at >= 0 && !lockstep_err) fail($sformatf("lockstep error of word %0d gone after the clear", w));
          if (run_detected()) begin
            pause_detected++;
            if (first_diff >= 0 && error_at - first_diff > pause_latency_max) begin
              pause_latency_max = error_at - first_diff;
            end
          end else if (first_diff < 0 && !hung) begin
            pause_masked++;
          end else begin
            pause_escaped++;
            text = $sformatf(
                "pause escape: word %0d (p_b 0.%0d), %s of %s in cycle %0d (pause %0d of %0d, cycles %0d to %0d), first difference in cycle %0d, expected %h, seen %h, %s",
                w, word_rate[w], variant ? $sformatf("deposit of %0h", done_state) : $sformatf("flip of bit %0d", done_bit),
                STATE_REGISTER, cycle, p + 1, pause_start.size(), pause_start[p], pause_end[p], first_diff,
                diff_expected, diff_seen,
                hung ? "run hung" : error_at < 0 ? $sformatf("no lockstep error within %0d cycles", SILENT_WINDOW) :
                $sformatf("lockstep error in cycle %0d", error_at));
            fail(text);
          end
        end
      end
    end
    pause_rate_words[word_rate[w]]++;
  endtask

  // A run restored from a snapshot without a flip must follow the fault-free run to its end
  task automatic restore_run(int w);
    $assertoff(0, u_dut);
    restore_from = $urandom_range(snapshots - 1, 1);
    flip_cycle = -SNAPSHOT_STEP;
    flip_partner_register = -1;
    restore_check = 1'b1;
    faulted = 1'b1;
    run_word(w);
    faulted = 1'b0;
    restore_check = 1'b0;
    checks++;
    if (first_diff >= 0 || error_at >= 0 || hung) begin
      fail($sformatf("run restored from cycle %0d differs from the fault-free run in cycle %0d (error %0d)",
                     restore_from * SNAPSHOT_STEP, first_diff, error_at));
    end
  endtask

  task automatic load_words(string path);
    int fd;
    int count;
    int value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "pair: cannot open %s", path);
    count = $fscanf(fd, "%h %h", value, num_words);
    if (count != 2 || value != N) $fatal(1, "pair: %s was written for another word length", path);
    if (num_words == 0 || num_words > MAX_WORDS) $fatal(1, "pair: %0d words in %s", num_words, path);
    for (int w = 0; w < num_words; w++) begin
      for (int j = 0; j < N; j++) if ($fscanf(fd, "%h", word_y[w][j]) != 1) $fatal(1, "pair: short file");
      for (int j = 0; j < N; j++) if ($fscanf(fd, "%h", word_cls[w][j]) != 1) $fatal(1, "pair: short file");
      for (int j = 0; j < FEEDS; j++) if ($fscanf(fd, "%h", word_symbol[w][j]) != 1) $fatal(1, "pair: short file");
      for (int j = 0; j < FEEDS; j++) if ($fscanf(fd, "%h", word_margin[w][j]) != 1) $fatal(1, "pair: short file");
      for (int t = 0; t < PASS_W; t++) begin
        if ($fscanf(fd, "%h", value) != 1) $fatal(1, "pair: short file");
        word_pass[w][t] = value[0];
      end
      if ($fscanf(fd, "%h", value) != 1) $fatal(1, "pair: short file");
      word_fail[w] = value[0];
      for (int j = 0; j < N; j++) if ($fscanf(fd, "%h", word_decoded[w][j]) != 1) $fatal(1, "pair: short file");
      for (int j = 0; j < N; j++) begin
        if ($fscanf(fd, "%h", value) != 1) $fatal(1, "pair: short file");
        word_decoded_bit[w][j] = value[0];
      end
      for (int j = 0; j < FEEDS; j++) if ($fscanf(fd, "%h", word_gap[w][j]) != 1) $fatal(1, "pair: short file");
      for (int j = 0; j < N; j++) if ($fscanf(fd, "%h", word_spacing[w][j]) != 1) $fatal(1, "pair: short file");
      if ($fscanf(fd, "%h", word_rate[w]) != 1) $fatal(1, "pair: short file");
    end
    $fclose(fd);
  endtask

  // Targets: every register (or every bit) once in random order, then random bits
  int target_register[MAX_RUNS];
  int target_bit[MAX_RUNS];

  task automatic plan_targets(int total, bit every_bit);
    int count;
    int pick;
    int target;
    int swap;
    count = 0;
    if (every_bit) begin
      for (int r = 0; r < FLIP_REGISTERS; r++) begin
        for (int b = 0; b < flip_bits[r]; b++) begin
          target_register[count] = r;
          target_bit[count] = b;
          count++;
        end
      end
    end else begin
      for (int r = 0; r < FLIP_REGISTERS; r++) begin
        target_register[count] = r;
        target_bit[count] = $urandom_range(flip_bits[r] - 1);
        count++;
      end
    end
    while (count < total) begin
      pick = $urandom_range(FLIP_BITS - 1);
      target = 0;
      while (target + 1 < FLIP_REGISTERS && bit_base[target + 1] <= pick) target++;
      target_register[count] = target;
      target_bit[count] = pick - bit_base[target];
      count++;
    end
    for (int i = count - 1; i > 0; i--) begin
      pick = $urandom_range(i);
      swap = target_register[i];
      target_register[i] = target_register[pick];
      target_register[pick] = swap;
      swap = target_bit[i];
      target_bit[i] = target_bit[pick];
      target_bit[pick] = swap;
    end
  endtask

  initial begin
    string path;
    string mode;
    int total;
    int doubles;
    int planned;
    int next;
    int per_word;
    int extra;
    int pick;
    int registers_covered;
    int registers_fd;
    int bits_covered;
    int paired[$];
    bit every_bit;

    errors = 0;
    checks = 0;
    runs = 0;
    detected = 0;
    masked = 0;
    silent = 0;
    double_runs = 0;
    double_detected = 0;
    double_silent = 0;
    converged = 0;
    after_done = 0;
    latency_flip_max = 0;
    latency_diff_max = 0;
    shown = 0;
    idle_rm_cycles = 0;
    idle_rm_gaps = 0;
    idle_gmd_cycles = 0;
    idle_gmd_gaps = 0;
    idle_request_high = 0;
    pause_runs = 0;
    pause_detected = 0;
    pause_masked = 0;
    pause_escaped = 0;
    pause_latency_max = 0;
    flip_deposit = 1'b0;
    run_active = 1'b0;
    recording = 1'b0;
    faulted = 1'b0;
    fault_armed = 1'b0;
    rst_n = 1'b0;
    idle_inputs();

    if (!$value$plusargs("words=%s", path)) path = "words.hex";
    if (!$value$plusargs("runs=%d", total)) total = 0;
    if (!$value$plusargs("doubles=%d", doubles)) doubles = 0;
    every_bit = $test$plusargs("every_bit");
    load_words(path);
    silent_fd = $fopen("silent.txt", "w");

    // Check the flip list against the elaborated widths
    state_register = -1;
    for (int r = 0; r < FLIP_REGISTERS; r++) begin
      if (flip_name[r] == STATE_REGISTER) state_register = r;
      bit_base[r] = (r == 0) ? 0 : bit_base[r - 1] + flip_bits[r - 1];
      register_runs[r] = 0;
      register_detected[r] = 0;
      register_silent[r] = 0;
      check($sformatf("width of %s", flip_name[r]), declared_bits(r), flip_bits[r]);
      if (flip_partner[r] >= 0) paired.push_back(r);
    end
    if (state_register < 0) $fatal(1, "pair: %s is not in the flip list", STATE_REGISTER);
    for (int b = 0; b < FLIP_BITS; b++) bit_hit[b] = 1'b0;
    if (every_bit && total < FLIP_BITS) total = FLIP_BITS;
    if (total > 0 && total < FLIP_REGISTERS) total = FLIP_REGISTERS;
    if (total > MAX_RUNS) $fatal(1, "pair: at most %0d runs", MAX_RUNS);
    mode = every_bit ? " over every bit in its still-used cycles" : "";
    $display("pair: %0d words, %0d flip targets in %0d registers (%0d bits), %0d runs%s, %0d double flips",
             num_words, FLIP_ELEMENTS, FLIP_REGISTERS, FLIP_BITS, total, mode, doubles);
    if (total > 0) plan_targets(total, every_bit);

    // Each word: the fault-free run against the model, then its share of the flips
    next = 0;
    planned = 0;
    for (int w = 0; w < num_words; w++) begin
      fault_free(w, every_bit);
      restore_run(w);
      pause_deposits(w);
      per_word = (total - next) / (num_words - w);
      extra = (doubles - planned) / (num_words - w);
      for (int i = 0; i < per_word; i++) begin
        faulted_run(w, target_register[next], target_bit[next],
                    draw_cycle(target_register[next], target_bit[next], every_bit), -1);
        next++;
        if (next % 500 == 0) begin
          $display("pair: %0d of %0d runs, detected %0d, masked %0d, silent %0d", next, total, detected,
                   masked, silent);
        end
      end
      for (int i = 0; i < extra && paired.size() > 0; i++) begin
        pick = paired[$urandom_range(paired.size() - 1)];
        faulted_run(w, pick, $urandom_range(flip_bits[pick] - 1),
                    draw_cycle(pick, 0, 1'b0), flip_partner[pick]);
        planned++;
      end
      $display("pair: word %0d of %0d (p_b 0.%0d) decoded as the model, %0d cycles, done at %0d, %0d errors so far",
               w + 1, num_words, word_rate[w], ref_length, ref_done, errors);
    end
    $fclose(silent_fd);

    // Coverage of the targets
    registers_covered = 0;
    bits_covered = 0;
    for (int r = 0; r < FLIP_REGISTERS; r++) begin
      if (register_runs[r] > 0) registers_covered++;
      else if (total > 0) fail($sformatf("no run flipped %s", flip_name[r]));
    end
    for (int b = 0; b < FLIP_BITS; b++) if (bit_hit[b]) bits_covered++;

    // Write the runs of each register
    registers_fd = $fopen("registers.txt", "w");
    $fdisplay(registers_fd, "register bits runs detected silent");
    for (int r = 0; r < FLIP_REGISTERS; r++) begin
      $fdisplay(registers_fd, "%s %0d %0d %0d %0d", flip_name[r], flip_bits[r], register_runs[r],
                register_detected[r], register_silent[r]);
    end
    $fclose(registers_fd);

    // Report the figures before judging them
    if (total > 0) begin
      $display("pair: runs %0d, detected %0d, masked %0d (%0d back on the fault-free state before the end), silent %0d",
               runs, detected, masked, converged, silent);
      $display("pair: registers covered %0d of %0d, bits covered %0d of %0d, flips after done %0d",
               registers_covered, FLIP_REGISTERS, bits_covered, FLIP_BITS, after_done);
      $display("pair: largest detection latency %0d cycles from the flip, %0d from the first output difference",
               latency_flip_max, latency_diff_max);
    end
    $display("pair: clock requests low in idle: RM in %0d cycles of %0d gaps, GMD in %0d cycles of %0d gaps, %0d cycles high",
             idle_rm_cycles, idle_rm_gaps, idle_gmd_cycles, idle_gmd_gaps, idle_request_high);
    $display("pair: GMD done deposited in read pauses: %0d runs, detected %0d, masked %0d, escaped %0d, largest latency %0d cycles from the first difference",
             pause_runs, pause_detected, pause_masked, pause_escaped, pause_latency_max);
    if (double_runs > 0) begin
      $display("pair: same bit in both copies in the same cycle: %0d runs, %0d detected (%0d%%), %0d with a copy A output changed and no lockstep error",
               double_runs, double_detected, 100 * double_detected / double_runs, double_silent);
    end

    if (every_bit && bits_covered != FLIP_BITS) fail($sformatf("%0d bits were never flipped", FLIP_BITS - bits_covered));
    if (total > 0 && after_done == 0) fail("no flip landed after the decode's done");
    if (silent != 0) fail($sformatf("%0d silent runs", silent));
    if (idle_rm_gaps == 0 || idle_gmd_gaps == 0) fail("no idle gap of the RM or the GMD side was checked");
    if (idle_request_high > SHOWN_CASES) fail($sformatf("%0d idle cycles with a clock request high", idle_request_high));
    if (pause_rate_words.num() < 2) fail($sformatf("read pause deposits ran at %0d p_b levels, 2 needed", pause_rate_words.num()));
    if (pause_escaped != 0) fail($sformatf("%0d read pause deposits escaped", pause_escaped));

    if (errors != 0) $fatal(1, "TEST FAILED: %0d of %0d checks", errors, checks);
    $display("TEST PASSED: %0d checks, %0d runs, %0d idle request checks, %0d read pause deposits", checks,
             runs + double_runs, idle_rm_cycles + idle_gmd_cycles, pause_runs);
    $finish;
  end

  // Note at each rising edge whether the GMD clock runs and which GMD flags the block takes.
  // This process is declared last because the simulator seeds each process in declaration
  // order, and an earlier one would change the campaign's random draws for a given seed.
  always @(posedge clk) begin
    if (run_active && sample > 0 && sample <= MAX_CYCLES) begin
      if (recording) gmd_stopped[sample-1] = !gmd_enable;
      edge_flags = gmd_flags();
    end
  end

endmodule
