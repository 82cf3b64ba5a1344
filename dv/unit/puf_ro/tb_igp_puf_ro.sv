// Ring-oscillator front end testbench

module tb_igp_puf_ro #(
    parameter int unsigned GROUPS = igp_pkg::RO_GROUPS,
    parameter int unsigned PAIRS  = igp_pkg::RO_PAIRS
) ();
  import igp_pkg::*;

  // The full array runs a short list, small sizes run every scenario
  localparam bit SHORT_LIST = (GROUPS * PAIRS > 256);
  localparam int unsigned ENT_W = 32;
  localparam int unsigned OSC_PER_GROUP = 64;
  localparam longint BASE_FREQ = 64'd163840;
  localparam logic [RO_COUNT_W-1:0] COUNT_FULL = '1;

  typedef enum int unsigned {
    C_NONE  = 0,
    C_CYCLE = 1,
    C_RUN   = 2,
    C_STOP  = 3,
    C_READ  = 4,
    C_TIE   = 5,
    C_WORD  = 6
  } clear_e;

  typedef enum int unsigned {
    M_SPREAD = 0,
    M_CLOSE  = 1,
    M_EQUAL  = 2,
    M_DEAD   = 3,
    M_SAT    = 4
  } mode_e;

  // One readout as the testbench runs it
  typedef struct {
    string name;
    bit enroll;
    int unsigned gate;
    mode_e mode;
    int unsigned ready_pct;
    int unsigned ready_stall;
    int unsigned ent_delay;
    clear_e clear_when;
    int unsigned clear_at;
    bit by_reset;
    bit power_dip;
    logic [RO_THRESH_W-1:0] t1;
    logic [RO_THRESH_W-1:0] t2;
    logic [RO_THRESH_W-1:0] t3;
    logic [RO_WINDOW_W-1:0] window_min;
    logic [RO_WINDOW_W-1:0] window_max;
    logic [RO_CLASS0_W-1:0] class0_max;
  } scenario_t;

  // Clock, reset and bookkeeping
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  bit reset_over = 1'b0;
  longint unsigned cycle = 0;
  int unsigned checks = 0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
      if (errors > 20) begin
        $fatal(1, "TEST FAILED: too many errors");
      end
    end
  endtask

  // Deterministic random numbers, the same in every simulator
  logic [31:0] stim_state;
  logic [31:0] plan_state;
  logic [31:0] junk_state;

  function automatic logic [31:0] next_random(inout logic [31:0] state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int unsigned below(input int unsigned limit);
    return (limit == 0) ? 0 : next_random(stim_state) % limit;
  endfunction

  function automatic int unsigned plan_below(input int unsigned limit);
    return (limit == 0) ? 0 : next_random(plan_state) % limit;
  endfunction

  function automatic logic [31:0] mix(input logic [31:0] value);
    logic [31:0] x;
    x = value * 32'h9E37_79B1;
    x ^= x >> 15;
    x = x * 32'h85EB_CA6B;
    x ^= x >> 13;
    return x;
  endfunction

  // Design under test
  config_t cfg;
  logic clear = 1'b0;
  logic start = 1'b0;
  logic enroll = 1'b0;
  logic powered = 1'b0;
  logic word_ready = 1'b0;
  logic ent_ack = 1'b0;
  logic [ENT_W-1:0] ent_data = '0;
  logic [RO_DATA_W-1:0] ro_rdata = '0;
  logic finish;
  logic word_valid;
  logic [PUF_WORD_W-1:0] word;
  logic [2*PUF_WORD_W-1:0] word_cls;
  logic window_fail;
  logic class0_fail;
  logic ent_req;
  logic [RO_GROUP_W-1:0] ro_group;
  logic ro_run;
  logic ro_cs;
  logic [RO_PAIR_W-1:0] ro_pair;
  logic busy;
  logic fsm_err;

  igp_puf_ro #(
      .GROUPS(GROUPS),
      .PAIRS (PAIRS)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_clear      (clear),
      .i_start      (start),
      .i_enroll     (enroll),
      .i_powered    (powered),
      .o_finish     (finish),
      .o_word_valid (word_valid),
      .o_word       (word),
      .o_word_cls   (word_cls),
      .i_word_ready (word_ready),
      .o_window_fail(window_fail),
      .o_class0_fail(class0_fail),
      .o_ent_req    (ent_req),
      .i_ent_ack    (ent_ack),
      .i_ent_data   (ent_data),
      .o_ro_group   (ro_group),
      .o_ro_run     (ro_run),
      .o_ro_cs      (ro_cs),
      .o_ro_pair    (ro_pair),
      .i_ro_rdata   (ro_rdata),
      .o_busy       (busy),
      .o_fsm_err    (fsm_err)
  );

  // Current scenario and its expected results, kept from the port alone
  scenario_t sc;
  bit active = 1'b0;
  int unsigned total_meas;
  int unsigned gate_len;
  int unsigned special_osc;
  logic [31:0] freq_seed;
  logic [31:0] noise_state;
  longint sums[GROUPS][PAIRS];
  logic [ENT_W-1:0] ties[GROUPS];
  int unsigned ties_drawn;
  int unsigned words_taken;
  int unsigned groups_read;
  int unsigned meas_started;
  int unsigned meas_read;
  int unsigned finishes;
  int unsigned late_reads;
  bit window_expect;
  int unsigned tie_bits;

  // Oscillator counts for the group measured last
  logic [RO_COUNT_W-1:0] counts[PAIRS][2];

  function automatic longint frequency(input int unsigned osc);
    longint pair_base;
    case (sc.mode)
      M_EQUAL: return BASE_FREQ;
      M_CLOSE: begin
        pair_base = BASE_FREQ + longint'(mix(freq_seed ^ (osc >> 1)) % 40001) - 20000;
        if (osc[0]) begin
          return pair_base + longint'(mix(freq_seed ^ osc) % 97) - 48;
        end
        return pair_base;
      end
      default: return BASE_FREQ + longint'(mix(freq_seed ^ osc) % 40001) - 20000;
    endcase
  endfunction

  function automatic logic [RO_COUNT_W-1:0] osc_count(input int unsigned osc,
                                                      input int unsigned cycles);
    longint value;
    if ((sc.mode == M_DEAD) && (osc == special_osc)) begin
      return '0;
    end
    if ((sc.mode == M_SAT) && (osc == special_osc)) begin
      return COUNT_FULL;
    end
    value = frequency(osc) * cycles;
    if (sc.mode != M_EQUAL) begin
      value += longint'(next_random(noise_state) & 32'h1_FFFF);
    end
    value = value >>> 16;
    return (value > 65535) ? COUNT_FULL : RO_COUNT_W'(value);
  endfunction

  // Array stub: clear the counters at the run rise, count the powered run cycles,
  // latch the counts when the run falls, return a pair one cycle after its read
  bit run_seen = 1'b0;
  int unsigned run_cycles;
  int unsigned run_group;
  bit data_due = 1'b0;
  logic [RO_DATA_W-1:0] data_next;

  always @(posedge clk) begin
    if (ro_run) begin
      if (!run_seen) begin
        run_cycles = 0;
        run_group  = ro_group;
      end
      run_cycles += powered ? 1 : 0;
    end else if (run_seen) begin
      for (int unsigned p = 0; p < PAIRS; p++) begin
        for (int unsigned s = 0; s < 2; s++) begin
          counts[p][s] = osc_count(OSC_PER_GROUP * run_group + 2 * p + s, run_cycles);
        end
      end
    end
    run_seen = ro_run;
    data_due = ro_cs;
    if (ro_cs && (ro_pair < PAIRS)) begin
      data_next = {counts[ro_pair][1], counts[ro_pair][0]};
    end
  end

  // Drive read data only in the cycle after a read, noise otherwise
  always @(negedge clk) begin
    ro_rdata <= data_due ? data_next : next_random(junk_state);
  end

  // Exact window rule: c = 65535, c x 2^16 < min x 2^e or c x 2^16 > max x 2^e
  function automatic bit outside_window(input logic [RO_COUNT_W-1:0] count);
    longint scaled;
    scaled = longint'(count) * 65536;
    return (count == COUNT_FULL) || (scaled < longint'(sc.window_min) * gate_len) ||
        (scaled > longint'(sc.window_max) * gate_len);
  endfunction

  // Exact class rule: the number of thresholds with |S| x 2^16 >= T x 2^e
  function automatic int unsigned class_of(input longint sum);
    longint magnitude;
    int unsigned result;
    if (sum == 0) begin
      return 0;
    end
    magnitude = (sum < 0) ? -sum : sum;
    result = 0;
    if (magnitude * 65536 >= longint'(sc.t1) * gate_len) result++;
    if (magnitude * 65536 >= longint'(sc.t2) * gate_len) result++;
    if (magnitude * 65536 >= longint'(sc.t3) * gate_len) result++;
    return result;
  endfunction

  function automatic logic [PUF_WORD_W-1:0] expected_word(input int unsigned g);
    logic [PUF_WORD_W-1:0] result;
    result = '0;
    for (int unsigned p = 0; p < PAIRS; p++) begin
      if (sums[g][p] > 0) begin
        result[p] = 1'b1;
      end else if ((sums[g][p] == 0) && sc.enroll) begin
        result[p] = ties[g][p];
      end
    end
    return result;
  endfunction

  function automatic logic [2*PUF_WORD_W-1:0] expected_cls(input int unsigned g);
    logic [2*PUF_WORD_W-1:0] result;
    result = '0;
    if (sc.enroll) begin
      for (int unsigned p = 0; p < PAIRS; p++) begin
        result[2*p+:2] = 2'(class_of(sums[g][p]));
      end
    end
    return result;
  endfunction

  // Protocol checker of the array port, independent of the design's state
  bit measured = 1'b0;
  bit finish_due = 1'b0;
  int unsigned high_len;
  int unsigned low_len = 0;
  int unsigned since_read = 2;
  int unsigned reads;
  int unsigned meas_group;
  logic [RO_GROUP_W-1:0] held_group;
  bit clear_seen = 1'b0;
  bit run_prev = 1'b0;
  bit req_prev = 1'b0;
  bit window_seen = 1'b0;
  bit window_prev = 1'b0;
  logic [PUF_WORD_W-1:0] held_word;
  logic [2*PUF_WORD_W-1:0] held_cls;
  logic [PUF_WORD_W-1:0] want_word;
  logic [2*PUF_WORD_W-1:0] want_cls;
  bit held_valid = 1'b0;

  always @(posedge clk) begin
    if (rst_n && !clear_seen) begin
      check(!fsm_err, "state not one-hot");

      // Finish: one pulse in the cycle after the last read of the readout
      check(finish == finish_due, $sformatf("finish %0b, expected %0b", finish, finish_due));
      finishes += finish ? 1 : 0;
      finish_due = 1'b0;

      // Run: only in a readout, after every read of the previous measurement, two cycles
      // after the last read, exactly 2^e cycles long, with the group held
      if (ro_run) begin
        check(!ro_cs, "run and read together");
        if (!run_prev) begin
          check(active && (meas_started < total_meas), "run outside a readout");
          check(!measured, "run before every pair was read");
          check(since_read >= 1, "run rises within two cycles of a read");
          check(powered, "run rises without power");
          meas_group = sc.enroll ? meas_started / RO_MEASURES : meas_started;
          check(ro_group == RO_GROUP_W'(meas_group), $sformatf(
                "measurement %0d on group %0d, expected %0d", meas_started, ro_group, meas_group));
          held_group = ro_group;
          high_len = 1;
          measured = 1'b1;
          reads = 0;
          meas_started++;
        end else begin
          high_len++;
          check(high_len <= gate_len, "run longer than the gate");
          check(ro_group == held_group, "group changed during the run");
        end
      end else begin
        if (run_prev) begin
          check(high_len == gate_len, $sformatf(
                "run of %0d cycles, expected %0d", high_len, gate_len));
        end
        if (measured) begin
          check(ro_group == held_group, "group changed before the last read");
        end else begin
          check(ro_group == '0, "group shown outside a measurement");
        end
      end

      // Reads: after the stop time, while powered, once per pair and in order
      if (ro_cs) begin
        if ((reads == 0) && (low_len > RO_STOP)) begin
          late_reads++;
        end
        check(measured, "read without a measurement");
        check(low_len >= RO_STOP, $sformatf("read %0d cycles after the run", low_len));
        check(powered, "read without power");
        check(ro_pair == RO_PAIR_W'(reads), $sformatf(
              "read of pair %0d, expected %0d", ro_pair, reads));
        if (measured && (ro_pair < PAIRS) && (meas_group < GROUPS)) begin
          for (int unsigned s = 0; s < 2; s++) begin
            if (outside_window(counts[ro_pair][s])) begin
              window_expect = 1'b1;
            end
          end
          sums[meas_group][ro_pair] += longint'(counts[ro_pair][0]) - longint'(counts[ro_pair][1]);
        end
        reads++;
        since_read = 0;
        if (reads == PAIRS) begin
          measured = 1'b0;
          meas_read++;
          if (!sc.enroll || (meas_read % RO_MEASURES == 0)) begin
            groups_read++;
          end
          finish_due = (meas_read == total_meas);
        end
      end else begin
        check(ro_pair == '0, "pair shown without a read");
        since_read++;
      end
      low_len = ro_run ? 0 : low_len + 1;

      // Window flag: never ahead of a count outside the window, and sticky
      check(!window_fail || window_seen, "window flag without a count outside the window");
      check(window_fail || !window_prev, "window flag fell");
      window_seen = window_expect;
      window_prev = window_fail;
      check(!class0_fail || !busy, "class 0 flag before the last word was taken");

      // Tie words: one per group, asked for only after the group's last measurement
      if (ent_req) begin
        check(sc.enroll, "tie word asked for in a reconstruct");
        if (!req_prev) begin
          check(groups_read > ties_drawn, "tie word asked for before its group was measured");
        end
      end
      if (ent_req && ent_ack) begin
        check(ties_drawn < GROUPS, "more tie words than groups");
        if (ties_drawn < GROUPS) begin
          ties[ties_drawn] = ent_data;
          tie_bits += $countones(ent_data);
        end
        ties_drawn++;
      end

      // Words: in group order, held until taken, zero when not valid
      if (held_valid && !clear_seen) begin
        check(word_valid && (word == held_word) && (word_cls == held_cls),
              "word changed before it was taken");
      end
      if (!word_valid) begin
        check((word == '0) && (word_cls == '0), "word not zero while not valid");
      end
      if (word_valid && word_ready) begin
        check(words_taken < GROUPS, "more words than groups");
        if (words_taken < GROUPS) begin
          check(groups_read > words_taken, "word before its group was measured");
          check(!sc.enroll || (ties_drawn > words_taken), "enroll word before its tie word");
          want_word = expected_word(words_taken);
          want_cls  = expected_cls(words_taken);
          check(word == want_word, $sformatf(
                "word %0d is %08h, expected %08h", words_taken, word, want_word));
          check(word_cls == want_cls, $sformatf(
                "classes %0d are %016h, expected %016h", words_taken, word_cls, want_cls));
        end
        words_taken++;
      end
      held_valid = word_valid && !word_ready && !clear;
      held_word  = word;
      held_cls   = word_cls;

      // Quiet when idle
      if (!busy) begin
        check(!ro_run && !ro_cs && (ro_group == '0) && !word_valid && !ent_req && !finish,
              "port active while idle");
      end
      run_prev = ro_run;
      req_prev = ent_req;
    end

    // After a clear every output is low or zero, and the checker starts afresh
    if (rst_n && clear_seen) begin
      check(
          !ro_run && !ro_cs && (ro_pair == '0) && (ro_group == '0) && !finish && !word_valid &&
            (word == '0) && (word_cls == '0) && !ent_req && !window_fail && !class0_fail &&
            !busy,
          "outputs not quiet after a clear");
    end
    if (rst_n && start && !busy && !clear) begin
      window_expect = 1'b0;
      window_seen   = 1'b0;
      window_prev   = 1'b0;
    end
    clear_seen = rst_n ? clear : reset_over;
    if (clear_seen) begin
      measured = 1'b0;
      finish_due = 1'b0;
      run_prev = 1'b0;
      req_prev = 1'b0;
      held_valid = 1'b0;
      window_prev = 1'b0;
      since_read = 2;
    end
  end

  // Common part: power after a delay until the finish or a clear, random word
  // backpressure with stalls, tie words after random delays. Inputs change on the
  // falling edge only.
  int unsigned power_wait;
  int unsigned stall_left = 0;
  int unsigned ent_wait = 0;
  int unsigned dip_left = 0;
  int unsigned stalled_word;
  bit power_done = 1'b0;

  always @(negedge clk) begin
    logic powered_next;
    logic ready_next;
    logic ack_next;

    powered_next = powered;
    if (finish || clear_seen) begin
      power_done   = 1'b1;
      powered_next = 1'b0;
    end else if (dip_left != 0) begin
      dip_left--;
      powered_next = (dip_left == 0);
    end else if (sc.power_dip && powered && ro_run && (high_len == gate_len - 4)) begin
      dip_left = 20;
      powered_next = 1'b0;
    end else if (active && !power_done && !powered) begin
      if (power_wait == 0) begin
        powered_next = 1'b1;
      end else begin
        power_wait--;
      end
    end
    powered <= powered_next;

    if (stall_left != 0) begin
      stall_left--;
      ready_next = 1'b0;
    end else if ((sc.ready_stall != 0) && word_valid && (stalled_word != words_taken)) begin
      stall_left   = sc.ready_stall;
      stalled_word = words_taken;
      ready_next   = 1'b0;
    end else begin
      ready_next = (below(100) < sc.ready_pct);
    end
    word_ready <= ready_next;

    ack_next = 1'b0;
    if (ent_req) begin
      if (ent_wait == 0) begin
        ack_next = 1'b1;
        ent_wait = sc.ent_delay / 2 + below(sc.ent_delay / 2 + 1);
      end else begin
        ent_wait--;
      end
    end
    ent_ack  <= ack_next;
    ent_data <= next_random(stim_state);
  end

  function automatic bit clear_point(input clear_e when);
    case (when)
      C_RUN:   return ro_run;
      C_STOP:  return !ro_run && !ro_cs && measured;
      C_READ:  return ro_cs;
      C_TIE:   return ent_req;
      C_WORD:  return word_valid;
      default: return 1'b1;
    endcase
  endfunction

  // Run one readout and check its end
  task automatic run_readout(input scenario_t s);
    longint unsigned limit;
    longint unsigned begun;
    int unsigned class0_count;
    int unsigned histogram[4];
    bit class0_expect;

    sc = s;
    gate_len = 1 << s.gate;
    total_meas = s.enroll ? GROUPS * RO_MEASURES : GROUPS;
    freq_seed = mix(32'(cycle) ^ 32'hA5A5_0001);
    noise_state = freq_seed | 32'h1;
    special_osc = OSC_PER_GROUP * plan_below(GROUPS) + 2 * plan_below(PAIRS) + plan_below(2);
    for (int unsigned g = 0; g < GROUPS; g++) begin
      ties[g] = '0;
      for (int unsigned p = 0; p < PAIRS; p++) begin
        sums[g][p] = 0;
      end
    end
    ties_drawn = 0;
    words_taken = 0;
    groups_read = 0;
    meas_started = 0;
    meas_read = 0;
    finishes = 0;
    late_reads = 0;
    tie_bits = 0;
    power_done = 1'b0;
    stalled_word = '1;
    power_wait = plan_below(30);
    ent_wait = s.ent_delay / 2 + plan_below(s.ent_delay / 2 + 1);

    cfg.ro_gate = RO_GATE_W'(s.gate);
    cfg.ro_t1 = s.t1;
    cfg.ro_t2 = s.t2;
    cfg.ro_t3 = s.t3;
    cfg.ro_window_min = s.window_min;
    cfg.ro_window_max = s.window_max;
    cfg.ro_class0_max = s.class0_max;

    $display("puf_ro: %s, %s, e = %0d, %0d measurements", s.name,
             s.enroll ? "enroll" : "reconstruct", s.gate, total_meas);
    @(negedge clk);
    start  = 1'b1;
    enroll = s.enroll;
    active = 1'b1;
    begun  = cycle;
    @(negedge clk);
    start = 1'b0;
    enroll = !s.enroll;

    // Take a gate length other than the sampled one while busy
    cfg.ro_gate = RO_GATE_W'((s.gate == RO_GATE_MAX) ? RO_GATE_MIN : s.gate + 1);

    // Cut the readout short at a chosen step, or wait for its end
    limit = longint'(total_meas) * (gate_len + 64) * 4 + GROUPS * (s.ready_stall + s.ent_delay) +
        100000;
    if (s.clear_when != C_NONE) begin
      repeat (s.clear_at) @(negedge clk);
      while (busy && !clear_point(
          s.clear_when
      )) begin
        @(negedge clk);
        if (cycle > begun + limit) begin
          $fatal(1, "watchdog: no clear point in readout %s", s.name);
        end
      end
      // Hold reset low for exactly one edge and raise it with a nonblocking write at that
      // edge. The edge then samples the running readout, and the design's assertions are
      // not disabled there.
      if (s.by_reset) begin
        rst_n = 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
        @(negedge clk);
      end else begin
        clear = 1'b1;
        @(negedge clk);
        clear = 1'b0;
      end
      active = 1'b0;
      $display("puf_ro: %s %0d cycles in, %0d of %0d measurements started",
               s.by_reset ? "reset" : "cleared", cycle - begun, meas_started, total_meas);
      repeat (3) @(negedge clk);
      check(!busy && !ro_run && !ro_cs && !word_valid && !ent_req, "busy after a clear");
      return;
    end
    while (busy || (cycle < begun + 3)) begin
      @(negedge clk);
      if (cycle > begun + limit) begin
        $fatal(1, "watchdog: readout %s not done after %0d cycles", s.name, cycle - begun);
      end
    end
    active = 1'b0;

    // Compare the end state with the expected one
    class0_count = 0;
    histogram = '{default: 0};
    for (int unsigned g = 0; g < GROUPS; g++) begin
      for (int unsigned p = 0; p < PAIRS; p++) begin
        class0_count += (class_of(sums[g][p]) == 0) ? 1 : 0;
        histogram[class_of(sums[g][p])]++;
      end
    end
    class0_expect = s.enroll && (class0_count > s.class0_max);
    check(meas_read == total_meas, $sformatf(
          "%0d measurements read, expected %0d", meas_read, total_meas));
    check(words_taken == GROUPS, $sformatf("%0d words taken, expected %0d", words_taken, GROUPS));
    check(ties_drawn == (s.enroll ? GROUPS : 0), $sformatf("%0d tie words drawn", ties_drawn));
    check(finishes == 1, $sformatf("%0d finish pulses", finishes));
    check(window_fail == window_expect, $sformatf(
          "window flag %0b, expected %0b", window_fail, window_expect));
    check(class0_fail == class0_expect, $sformatf(
          "class 0 flag %0b, expected %0b (%0d bits, limit %0d)",
          class0_fail,
          class0_expect,
          class0_count,
          s.class0_max
          ));
    $display("puf_ro: done in %0d cycles, window %0b, class 0 flag %0b, %0d checks", cycle - begun,
             window_fail, class0_fail, checks);
    if (s.enroll) begin
      $display("puf_ro: classes 0 to 3: %0d %0d %0d %0d, %0d tie word bits set", histogram[0],
               histogram[1], histogram[2], histogram[3], tie_bits);
    end

    // Stalls and power dips must have held back some first reads
    if ((s.ready_stall != 0) || (s.ent_delay > 1000) || s.power_dip) begin
      check(late_reads != 0, "no first read was held back");
    end
    $display("puf_ro: %0d first reads held back", late_reads);

    // The flags hold while idle
    repeat (5) @(negedge clk);
    check((window_fail == window_expect) && (class0_fail == class0_expect),
          "flags not held after the readout");
  endtask

  function automatic scenario_t base(input string name, input bit is_enroll,
                                     input int unsigned gate, input mode_e mode);
    scenario_t result;
    result.name = name;
    result.enroll = is_enroll;
    result.gate = gate;
    result.mode = mode;
    result.ready_pct = 70;
    result.ready_stall = 0;
    result.ent_delay = 6;
    result.clear_when = C_NONE;
    result.clear_at = 0;
    result.by_reset = 1'b0;
    result.power_dip = 1'b0;
    result.t1 = RO_T1_RESET;
    result.t2 = RO_T2_RESET;
    result.t3 = RO_T3_RESET;
    result.window_min = RO_WINDOW_MIN_RESET;
    result.window_max = RO_WINDOW_MAX_RESET;
    result.class0_max = RO_CLASS0_MAX_RESET;
    return result;
  endfunction

  // Window fields that put a count of exactly 2.5 x 2^e on a window edge
  localparam logic [RO_WINDOW_W-1:0] EDGE = RO_WINDOW_W'(BASE_FREQ);

  scenario_t plan;

  initial begin
    stim_state = 32'h1234_5678;
    plan_state = 32'h0BAD_F00D;
    junk_state = 32'h5EED_0003;
    cfg = '0;
    cfg.ro_source = 1'b1;
    $display("puf_ro: GROUPS = %0d, PAIRS = %0d", GROUPS, PAIRS);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    reset_over = 1'b1;
    repeat (2) @(negedge clk);

    // Normal readouts
    run_readout(base("spread counts", 1'b0, 10, M_SPREAD));
    plan = base("close pairs", 1'b1, 10, M_CLOSE);
    run_readout(plan);

    // Clear in the middle, then a full readout
    plan = base("clear in the run", 1'b1, 10, M_CLOSE);
    plan.clear_when = C_CYCLE;
    plan.clear_at = 200 + plan_below(600);
    run_readout(plan);
    if (SHORT_LIST) begin
      plan = base("spread counts after a clear", 1'b0, 12, M_SPREAD);
      plan.ready_stall = 10000;
      run_readout(plan);
      plan = base("equal counts over the class 0 limit", 1'b1, 10, M_EQUAL);
      plan.class0_max = RO_CLASS0_W'(GROUPS * PAIRS - 1);
      run_readout(plan);
    end else begin
      plan = base("close pairs after a clear", 1'b1, 11, M_CLOSE);
      plan.ready_pct = 30;
      run_readout(plan);
      run_readout(base("spread counts", 1'b0, 12, M_SPREAD));
      run_readout(base("spread counts", 1'b1, 11, M_SPREAD));

      // Every sum zero: tie bits and class 0 everywhere, at and over the limit
      plan = base("equal counts over the class 0 limit", 1'b1, 10, M_EQUAL);
      plan.class0_max = RO_CLASS0_W'(GROUPS * PAIRS - 1);
      run_readout(plan);
      check(tie_bits != 0, "no tie bit was set");
      plan = base("equal counts at the class 0 limit", 1'b1, 12, M_EQUAL);
      plan.class0_max = RO_CLASS0_W'(GROUPS * PAIRS);
      run_readout(plan);

      // Counts outside the window, and counts on its edges
      run_readout(base("dead oscillator", 1'b0, 12, M_DEAD));
      run_readout(base("saturated counter", 1'b1, 10, M_SAT));
      plan = base("count on the upper edge", 1'b0, 11, M_EQUAL);
      plan.window_max = EDGE;
      run_readout(plan);
      plan = base("count above the upper edge", 1'b0, 11, M_EQUAL);
      plan.window_max = EDGE - 1'b1;
      run_readout(plan);
      plan = base("count on the lower edge", 1'b0, 10, M_EQUAL);
      plan.window_min = EDGE;
      run_readout(plan);
      plan = base("count below the lower edge", 1'b0, 12, M_EQUAL);
      plan.window_min = EDGE + 1'b1;
      run_readout(plan);
      plan = base("tight window", 1'b0, 10, M_SPREAD);
      plan.window_min = EDGE - RO_WINDOW_W'(12000);
      plan.window_max = EDGE + RO_WINDOW_W'(12000);
      run_readout(plan);

      // Thresholds of other sizes and orders
      plan = base("other thresholds", 1'b1, 12, M_CLOSE);
      plan.t1 = 16'd0;
      plan.t2 = 16'd1000;
      plan.t3 = 16'd40;
      run_readout(plan);
      plan = base("other thresholds", 1'b1, 11, M_CLOSE);
      plan.t1 = 16'd64;
      plan.t2 = 16'd128;
      plan.t3 = 16'hFFFF;
      plan.class0_max = '0;
      run_readout(plan);

      // Stalls: words not taken for a long time, slow tie words, a power dip
      plan = base("word stalls", 1'b0, 10, M_SPREAD);
      plan.ready_stall = 3000;
      plan.ready_pct = 50;
      run_readout(plan);
      plan = base("word stalls", 1'b1, 10, M_CLOSE);
      plan.ready_stall = 40000;
      plan.ready_pct = 5;
      run_readout(plan);
      plan = base("slow tie words", 1'b1, 10, M_CLOSE);
      plan.ent_delay = 40000;
      run_readout(plan);
      plan = base("power dip", 1'b0, 10, M_SPREAD);
      plan.power_dip = 1'b1;
      run_readout(plan);

      // Clears at every step of a measurement and of the word hand-over
      for (int unsigned k = 0; k < 12; k++) begin
        plan = base("clear", k[0], 10, M_CLOSE);
        plan.clear_when = clear_e'(C_RUN + (k % 5));
        plan.clear_at = plan_below(k[0] ? 8 * 1100 : 2 * 1100);
        plan.ready_pct = 20;
        plan.ent_delay = 200;
        if ((plan.clear_when == C_TIE) && !plan.enroll) begin
          plan.clear_when = C_WORD;
        end
        run_readout(plan);
      end
      run_readout(base("spread counts after clears", 1'b1, 10, M_SPREAD));

      // One-cycle resets at every step, each followed by a full readout
      for (int unsigned k = 0; k < 10; k++) begin
        plan = base("one-cycle reset", k[0], 10, M_CLOSE);
        plan.clear_when = clear_e'(C_RUN + (k % 5));
        plan.clear_at = plan_below(k[0] ? 8 * 1100 : 2 * 1100);
        plan.by_reset = 1'b1;
        plan.ready_pct = 20;
        plan.ent_delay = 200;
        if ((plan.clear_when == C_TIE) && !plan.enroll) begin
          plan.clear_when = C_WORD;
        end
        run_readout(plan);
      end
      run_readout(base("close pairs after resets", 1'b1, 10, M_CLOSE));
    end

    repeat (10) @(negedge clk);
    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d of %0d checks", errors, checks);
    end
    $display("TEST PASSED: %0d checks", checks);
    $finish;
  end

endmodule
