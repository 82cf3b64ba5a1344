// Attestation tests

  // Step kinds and marks, as in gen_attest.py
  localparam int unsigned KIND_MEASURE = 9;
  localparam int unsigned KIND_ATTEST_KEY = 10;
  localparam int unsigned KIND_ATTEST_SIGN = 11;
  localparam int unsigned ATTEST_ZEROIZE = 1;
  localparam int unsigned ATTEST_RESET = 2;
  localparam int unsigned DEPOSIT_ROW = 1;
  localparam int unsigned DEPOSIT_ALU = 2;

  localparam int unsigned OUT_WORDS = 16;
  localparam int unsigned MEASURE_WORDS = 8;
  localparam int unsigned SPEC_ATTEST_CYCLES_LIMIT = 2_500_000;
  localparam int unsigned ATTEST_COMMAND_LIMIT = 3_000_000;
  localparam int unsigned ATTEST_ALERT_DELAY = 4;
  localparam logic [31:0] ATTEST_CAUSE_FAULT = 32'h1 << (16 + FATAL_FAULT);
  localparam logic [31:0] ATTEST_CAUSE_FATAL = 32'h001f_0000;

  // A MEASURE is stopped this many cycles into its Keccak operation
  localparam int unsigned MEASURE_ABORT_BUSY = 40;

  // Cycles between two ATTEST_OUT reads while a command runs, at least
  localparam int unsigned READ_GAP = 24;

  // The engine's clock gate must be closed this many cycles after an attest result
  localparam int unsigned PKA_GATE_DELAY = 16;

  // Requests of the attest hooks
  localparam int unsigned ATTEST_ARM = 1;
  localparam int unsigned ATTEST_DISARM = 2;
  localparam int unsigned ATTEST_ROWS = 3;

  // Checks that each deposit plan must fail, and those it leaves good. The row plan
  // hits the second d, the first k, R0's X in the ladder and the first s. The ALU
  // plan hits the base point, an ALU operand in the ladder and R0's Z.
  localparam logic [NUM_PKA_CHECKS-1:0] ROW_PLAN_BAD = (1 << CK_D) | (1 << CK_K) |
      (1 << CK_SCALAR) | (1 << CK_CURVE) | (1 << CK_LADDER) | (1 << CK_S) | (1 << CK_OUT);
  localparam logic [NUM_PKA_CHECKS-1:0] ROW_PLAN_GOOD = (1 << CK_BASE);
  localparam logic [NUM_PKA_CHECKS-1:0] ALU_PLAN_BAD = (1 << CK_BASE) | (1 << CK_CURVE) |
      (1 << CK_Z) | (1 << CK_LADDER) | (1 << CK_OUT);
  localparam logic [NUM_PKA_CHECKS-1:0] ALU_PLAN_GOOD = (1 << CK_D) | (1 << CK_K) |
      (1 << CK_SCALAR) | (1 << CK_S);

  // Cycle constants of the specification, one per timed opcode
  localparam int unsigned TIMED_MEASURE = 0;
  localparam int unsigned TIMED_KEY = 1;
  localparam int unsigned TIMED_SIGN = 2;
  localparam int unsigned TIMED_KINDS = 3;

  typedef struct {
    int unsigned sample;
    int unsigned word;
    logic [31:0] data;
  } out_read_t;

  int unsigned attest_constant[TIMED_KINDS];
  bit attest_constant_given[TIMED_KINDS];
  int unsigned attest_counts[TIMED_KINDS][$];
  int unsigned attest_before = 0;
  int unsigned attest_runs = 0;
  out_read_t attest_reads[$];
  bit attest_reading = 1'b0;
  bit attest_reader_busy = 1'b0;
  int unsigned attest_reads_early = 0;
  int unsigned attest_reads_edge = 0;
  int unsigned attest_gate_checks = 0;

  // Name the timed opcode and the label of its constant
  function automatic string timed_name(int unsigned index);
    case (index)
      TIMED_MEASURE: return "CYCLES_MEASURE";
      TIMED_KEY: return "CYCLES_ATTEST_KEY";
      default: return "CYCLES_ATTEST_SIGN";
    endcase
  endfunction

  function automatic int unsigned timed_index(logic [3:0] opcode);
    case (opcode)
      OP_MEASURE: return TIMED_MEASURE;
      OP_ATTEST_KEY: return TIMED_KEY;
      default: return TIMED_SIGN;
    endcase
  endfunction

  function automatic logic [3:0] attest_opcode(int unsigned kind);
    case (kind)
      KIND_MEASURE: return OP_MEASURE;
      KIND_ATTEST_KEY: return OP_ATTEST_KEY;
      default: return OP_ATTEST_SIGN;
    endcase
  endfunction

  // Take each constant from its plusarg, or from the specification through the case
  // generator. A run without one still measures every count and fails at its end.
  function automatic void attest_constants();
    int unsigned value;
    for (int unsigned i = 0; i < TIMED_KINDS; i++) begin
      bit given = 1'b0;
      string key = {"spec.", timed_name(i)};
      case (i)
        TIMED_MEASURE: given = $value$plusargs("cycles_measure=%d", value);
        TIMED_KEY: given = $value$plusargs("cycles_attest_key=%d", value);
        default: given = $value$plusargs("cycles_attest_sign=%d", value);
      endcase
      key = key.tolower();
      if (!given && exp.has(key)) begin
        value = exp.get_int(key);
        given = 1'b1;
      end
      attest_constant_given[i] = given;
      attest_constant[i] = given ? value : 0;
      if (given) $display("attest: %s is %0d cycles", timed_name(i), value);
      else $display("attest: no value of %s given", timed_name(i));
    end
  endfunction

  // Every count of the run is one constant per opcode, equal to the specification's
  function automatic void attest_report(string what);
    for (int unsigned i = 0; i < TIMED_KINDS; i++) begin
      int unsigned low = '1;
      int unsigned high = 0;
      if (attest_counts[i].size() == 0) continue;
      for (int unsigned k = 0; k < attest_counts[i].size(); k++) begin
        if (attest_counts[i][k] < low) low = attest_counts[i][k];
        if (attest_counts[i][k] > high) high = attest_counts[i][k];
      end
      $display("%s: %0d counts of %s from %0d to %0d cycles", what, attest_counts[i].size(),
               timed_name(i), low, high);
      igp_check::equal($sformatf("%s: %s the same in every command", what, timed_name(i)), high,
                       low);
      igp_check::require($sformatf("%s: %s of %0d cycles within %0d", what, timed_name(i), high,
                                   SPEC_ATTEST_CYCLES_LIMIT), high <= SPEC_ATTEST_CYCLES_LIMIT);
      igp_check::require($sformatf("%s: a value of %s is given", what, timed_name(i)),
                         attest_constant_given[i]);
    end
    $display("%s: %0d attest commands, ATTEST_OUT read %0d times while one ran and %0d times in the cycle before its result, engine gate closed after %0d results",
             what, attest_runs, attest_reads_early, attest_reads_edge, attest_gate_checks);
  endfunction

  // Register reads

  task automatic check_measure(string what, logic [255:0] expected);
    for (int unsigned i = 0; i < MEASURE_WORDS; i++)
      apb.read_check($sformatf("%s: MEASURE%0d", what, i), REG_MEASURE0 + 12'(4 * i),
                     expected[32*i+:32]);
  endtask

  task automatic check_out(string what, logic [255:0] first, logic [255:0] second);
    for (int unsigned i = 0; i < OUT_WORDS; i++)
      apb.read_check($sformatf("%s: ATTEST_OUT%0d", what, i), REG_ATTEST_OUT0 + 12'(4 * i),
                     (i < 8) ? first[32*i+:32] : second[32*(i-8)+:32]);
  endtask

  task automatic check_out_expected(string name);
    check_out(name, exp.get({name, ".out.first"}), exp.get({name, ".out.second"}));
  endtask

  // Steps

  task automatic attest_steps(string list);
    int unsigned count = exp.get_int({list, ".count"});
    for (int unsigned i = 0; i < count; i++) attest_step($sformatf("%s.%0d", list, i));
  endtask

  task automatic attest_step(string name);
    if (exp.get_int({name, ".kind"}) >= KIND_MEASURE) attest_command(name);
    else run_step(name);
  endtask

  // Seek the command's entropy, withhold a word if the case says so, stage the label
  // and push
  task automatic attest_push(string name, output bit accepted);
    int unsigned kind = exp.get_int({name, ".kind"});
    logic slverr;
    env.ent.seek(exp.get_int({name, ".entropy_at"}));
    env.ent.held_cycles = 0;
    if (exp.has({name, ".hold"})) env.ent.hold_word = exp.get_int({name, ".hold"});
    attest_before = env.ent.delivered;
    env.write_label(exp.get({name, ".label"}));
    env.push(attest_opcode(kind), 3'd0, 4'd0, 4'd0, slverr);
    igp_check::equal({name, ": PSLVERR of the push"}, slverr, 1'b0);
    accepted = (slverr === 1'b0);
    if (!accepted) env.ent.hold_word = -1;
    else if (exp.has({name, ".hold"})) begin
      fork
        attest_hold(name);
      join_none
    end
  endtask

  // Hold one entropy word back. While it waits the Keccak unit stays idle, the
  // engine does not run and no result comes.
  task automatic attest_hold(string name);
    int unsigned cycles = exp.get_int({name, ".hold_cycles"});
    int unsigned start = ctl.cycle;
    int unsigned busy = 0;
    while (env.ent.held_cycles < cycles) begin
      @(negedge ctl.clk);
      if (env.ent.held_cycles > 0 &&
          (fault.keccak_busy === 1'b1 || fault.pka_run === 1'b1 || ctl.irq === 1'b1))
        busy++;
      if (ctl.cycle - start > ATTEST_COMMAND_LIMIT) $fatal(1, "%s: held word never requested", name);
    end
    $display("[%0d] %s: acknowledge of stream word %0d withheld for %0d cycles", ctl.cycle, name,
             env.ent.hold_word, env.ent.held_cycles);
    igp_check::equal({name, ": cycles with the Keccak unit, the engine or a result busy in the hold"},
                     busy, 0);
    env.ent.hold_word = -1;
  endtask

  // Read ATTEST_OUT word after word while the command runs, from its first entropy
  // word on. With the constant known, one read samples the cycle before RESULT
  // shows the result and the next one samples after it.
  task automatic attest_reader(string name);
    int unsigned used = exp.get_int({name, ".entropy_used"});
    int unsigned index = timed_index(attest_opcode(exp.get_int({name, ".kind"})));
    int unsigned word = 0;
    int unsigned edge_start = 0;
    attest_reader_busy = 1'b1;
    while (attest_reading && env.ent.delivered == attest_before) @(posedge ctl.clk);
    while (attest_reading) begin
      logic [31:0] data;

      // Note the start of the read that samples the cycle before the result
      if (edge_start == 0 && attest_constant_given[index] &&
          env.ent.delivered == attest_before + used)
        edge_start = env.ent.last_cycle + attest_constant[index] - 1 - APB_SAMPLE_DELAY;
      if (edge_start != 0 && ctl.cycle + APB_ACCESS_CYCLES + 1 >= edge_start) begin
        wait_cycle(edge_start);
        attest_read_word(word, data);
        attest_read_word((word + 1) % OUT_WORDS, data);
        break;
      end

      // Read one word, then wait, ready to stop early for the reads at the result
      attest_read_word(word, data);
      word = (word + 1) % OUT_WORDS;
      for (int unsigned gap = READ_GAP + (word * 7) % READ_GAP; gap > 0; gap--) begin
        @(posedge ctl.clk);
        if (edge_start == 0 && attest_constant_given[index] &&
            env.ent.delivered == attest_before + used)
          edge_start = env.ent.last_cycle + attest_constant[index] - 1 - APB_SAMPLE_DELAY;
        if (!attest_reading || (edge_start != 0 &&
                                ctl.cycle + APB_ACCESS_CYCLES + 1 >= edge_start))
          break;
      end
    end
    attest_reader_busy = 1'b0;
  endtask

  task automatic attest_read_word(int unsigned word, output logic [31:0] data);
    int unsigned sample = ctl.cycle + APB_SAMPLE_DELAY;
    apb.read(REG_ATTEST_OUT0 + 12'(4 * word), data);
    attest_reads.push_back('{sample: sample, word: word, data: data});
  endtask

  task automatic attest_stop_reader();
    attest_reading = 1'b0;
    while (attest_reader_busy) @(posedge ctl.clk);
  endtask

  // Reads that sampled before RESULT showed the result return zero, and later ones the
  // command's output
  function automatic void attest_check_reads(string name, int unsigned result_cycle,
                                            bit need_edge);
    logic [255:0] first = exp.get({name, ".out.first"});
    logic [255:0] second = exp.get({name, ".out.second"});
    int unsigned early = 0;
    int unsigned late = 0;
    int unsigned at_edge = 0;
    foreach (attest_reads[i]) begin
      logic [31:0] expected;
      int unsigned w = attest_reads[i].word;
      if (attest_reads[i].sample < result_cycle) begin
        expected = '0;
        early++;
        if (attest_reads[i].sample + 1 == result_cycle) at_edge++;
      end else begin
        expected = (w < 8) ? first[32*w+:32] : second[32*(w-8)+:32];
        late++;
      end
      igp_check::equal($sformatf("%s: ATTEST_OUT%0d sampled in cycle %0d, result in cycle %0d",
                                 name, w, attest_reads[i].sample, result_cycle),
                       attest_reads[i].data, expected);
    end
    igp_check::require({name, ": ATTEST_OUT read while the command ran"}, early > 0);
    if (need_edge) begin
      igp_check::equal({name, ": ATTEST_OUT reads in the cycle before the result"}, at_edge, 1);
      igp_check::require({name, ": ATTEST_OUT read after the result"}, late > 0);
    end
    attest_reads_early += early;
    attest_reads_edge += at_edge;
    $display("[%0d] %s: ATTEST_OUT read %0d times while the command ran and %0d times after",
             ctl.cycle, name, early, late);
    attest_reads.delete();
  endfunction

  // Wait until the engine's ladder has done a number of steps
  task automatic wait_ladder(string name, int unsigned steps);
    int unsigned start = ctl.cycle;
    while (!(fault.pka_run === 1'b1 && fault.ladder_steps >= steps)) begin
      @(negedge ctl.clk);
      if (ctl.irq === 1'b1) $fatal(1, "%s: result before ladder step %0d", name, steps);
      if (ctl.cycle - start > ATTEST_COMMAND_LIMIT) $fatal(1, "%s: ladder step %0d never came", name,
                                                          steps);
    end
  endtask

  // Ask the attest hooks for a deposit or its release and wait until it is served
  task automatic attest_request(int unsigned action);
    fault.attest_action = action;
    fault.attest_requests++;
    wait (fault.attest_served == fault.attest_requests);
  endtask

  // At the result the engine's work RAM rows, the RAM's read data register and every
  // engine register but the output register read zero
  task automatic check_cleared(string name);
    attest_request(ATTEST_ROWS);
    igp_check::equal({name, ": engine work RAM rows set at the result"}, fault.pka_rows_set, 0);
    igp_check::equal({name, ": work RAM read data set at the result"}, fault.secret_set[7], 1'b0);
    igp_check::equal({name, ": engine registers set at the result"}, fault.pka_set[2:0], '0);
  endtask

  // The engine's clock gate closes after the command
  task automatic check_pka_gate(string name);
    env.cycles(PKA_GATE_DELAY);
    igp_check::equal({name, ": engine clock enable after the result"}, fault.pka_clock, 1'b0);
    igp_check::equal({name, ": engine busy after the result"}, fault.pka_busy, 1'b0);
    attest_gate_checks++;
  endtask

  // One command from its push to its result: status, entropy words, cycle count, M and
  // ATTEST_OUT against the model
  task automatic attest_command(string name);
    int unsigned kind = exp.get_int({name, ".kind"});
    logic [3:0] opcode = attest_opcode(kind);
    logic [7:0] status = exp.get({name, ".status"});
    int unsigned used = exp.get_int({name, ".entropy_used"});
    bit read_during = exp.has({name, ".read_during"});
    logic [31:0] result;
    bit accepted;
    attest_push(name, accepted);
    if (!accepted) return;
    if (read_during) begin
      attest_reading = 1'b1;
      fork
        attest_reader(name);
      join_none
    end
    while (ctl.irq !== 1'b1) @(posedge ctl.clk);
    if (used > 0 && opcode != OP_MEASURE) check_cleared(name);
    if (read_during) attest_stop_reader();
    env.wait_result(result, ATTEST_COMMAND_LIMIT);
    igp_check::equal({name, ": result valid"}, result[31], 1'b1);
    igp_check::equal({name, ": result opcode"}, result[11:8], opcode);
    igp_check::equal({name, ": result status"}, result[7:0], status);
    attest_outcome(name, used);
    if (read_during)
      attest_check_reads(name, env.irq_rise_cycle,
                         attest_constant_given[timed_index(opcode)] && used > 0);
    check_measure(name, exp.get({name, ".measure"}));
    check_out_expected(name);
    if (used > 0 && opcode != OP_MEASURE && status != ST_ERR_FAULT) check_pka_gate(name);
  endtask

  // Entropy words and the cycle count of a command that posted its result
  task automatic attest_outcome(string name, int unsigned used);
    int unsigned index = timed_index(attest_opcode(exp.get_int({name, ".kind"})));
    int unsigned count;
    igp_check::equal({name, ": entropy words"}, env.ent.delivered - attest_before, used);
    if (used == 0) begin
      $display("[%0d] %s: status %02h, no entropy drawn", ctl.cycle, name,
               exp.get({name, ".status"}));
      return;
    end
    count = env.irq_rise_cycle - env.ent.last_cycle;
    attest_counts[index].push_back(count);
    attest_runs++;
    $display("[%0d] %s: status %02h, %0d cycles from the last entropy word to the result",
             ctl.cycle, name, exp.get({name, ".status"}), count);
    if (index != TIMED_MEASURE)
      $display("[%0d] %s: check codes %05h at the engine's done", ctl.cycle, name,
               fault.pka_codes);
    if (attest_constant_given[index])
      igp_check::equal($sformatf("%s: cycles from the last entropy word (%s)", name,
                                 timed_name(index)), count, attest_constant[index]);
  endtask

  // End a command early: a zeroize or a one-cycle reset, in a MEASURE's Keccak
  // operation or in the engine's ladder, followed by an access in the first cycle
  // that allows one
  task automatic attest_abort(string name, int unsigned how);
    int unsigned kind = exp.get_int({name, ".kind"});
    int unsigned used = exp.get_int({name, ".entropy_used"});
    int unsigned write_cycle;
    int unsigned steps = 0;
    logic busy;
    logic [31:0] data;
    bit read_during = exp.has({name, ".read_during"});
    bit accepted;
    attest_push(name, accepted);
    if (!accepted) return;
    if (read_during) begin
      attest_reading = 1'b1;
      fork
        attest_reader(name);
      join_none
    end
    if (kind == KIND_MEASURE) begin
      while (fault.keccak_busy !== 1'b1) @(negedge ctl.clk);
      env.cycles(MEASURE_ABORT_BUSY);
    end else begin
      wait_ladder(name, exp.get_int({name, ".abort_step"}));
    end
    if (read_during) attest_stop_reader();
    steps = fault.ladder_steps;
    busy = fault.keccak_busy;
    igp_check::equal({name, ": entropy words before the abort"}, env.ent.delivered - attest_before,
                     used);
    igp_check::equal({name, ": no result before the abort"}, ctl.irq, 1'b0);
    if (how == ATTEST_ZEROIZE) begin
      zeroize(write_cycle);
      apb.read(REG_STATUS, data);
      igp_check::equal({name, ": STATUS.zeroize_busy in the first cycle after the write"},
                       igp_regs::zeroize_busy(data), 1'b1);
      igp_check::equal({name, ": engine registers set after the STATUS read"}, fault.pka_set, '0);
      apb.read_check({name, ": ATTEST_OUT0 after the STATUS read"}, REG_ATTEST_OUT0, 32'h0);
      $display("[%0d] %s: zeroize written in cycle %0d, %0d ladder steps done, Keccak busy %b",
               ctl.cycle, name, write_cycle, steps, busy);
      zeroize_outcome(name, 1);
      apb.read_check({name, ": ALERT_CAUSE after the zeroize"}, REG_ALERT_CAUSE, 32'h0);
    end else begin
      reset_one_edge();
      apb.read_check({name, ": MEASURE0 in the first cycle after reset"}, REG_MEASURE0, 32'h0);
      $display("[%0d] %s: one-cycle reset in cycle %0d, %0d ladder steps done, Keccak busy %b",
               ctl.cycle, name, ctl.reset_cycle, steps, busy);
      env.wait_wipe();
      env.configure();
      env.check_vault({name, ": after reset"}, 32'h0);
    end
    if (read_during) attest_check_reads(name, '1, 1'b0);
    check_measure(name, exp.get({name, ".measure"}));
    check_out_expected(name);
    env.cycles(PKA_GATE_DELAY);
    igp_check::equal({name, ": engine busy after the abort"}, fault.pka_busy, 1'b0);
    igp_check::equal({name, ": engine registers set after the abort"}, fault.pka_set, '0);
  endtask

  // Each check the plan hits holds CODE_BAD at the run's done, and each it leaves
  // holds CODE_GOOD
  function automatic void check_codes(string name, logic [NUM_PKA_CHECKS-1:0] bad,
                                      logic [NUM_PKA_CHECKS-1:0] good);
    for (int unsigned c = 0; c < NUM_PKA_CHECKS; c++) begin
      logic [1:0] code = fault.pka_codes[2*c+:2];
      if (bad[c]) igp_check::equal($sformatf("%s: check %0d code", name, c), code, CODE_BAD);
      if (good[c]) igp_check::equal($sformatf("%s: check %0d code", name, c), code, CODE_GOOD);
    end
    $display("[%0d] %s: check codes %05h after %0d deposits", ctl.cycle, name, fault.pka_codes,
             fault.attest_deposits);
  endfunction

  // A deposit in the ladder: ERR_FAULT at the usual count, the fatal alert within four
  // cycles of the result, ATTEST_OUT zero, M kept and every push refused, then reset
  task automatic attest_fault(string name);
    int unsigned kind = exp.get_int({name, ".kind"});
    logic [3:0] opcode = attest_opcode(kind);
    int unsigned used = exp.get_int({name, ".entropy_used"});
    int unsigned start;
    int unsigned result_cycle;
    int unsigned rise = 0;
    logic [31:0] data;
    logic slverr;
    bit accepted;
    fault.fatal_allowed = 1'b1;
    fault.attest_target = exp.get_int({name, ".deposit"});
    fault.attest_step = exp.get_int({name, ".deposit_step"});
    attest_request(ATTEST_ARM);
    attest_push(name, accepted);
    if (!accepted) return;
    start = ctl.cycle;
    while (ctl.irq !== 1'b1) begin
      @(posedge ctl.clk);
      if (ctl.alert_fatal === 1'b1 && rise == 0) rise = ctl.cycle;
      if (ctl.cycle - start > ATTEST_COMMAND_LIMIT) $fatal(1, "%s: no result", name);
    end
    result_cycle = ctl.cycle;
    check_cleared(name);
    fork
      begin
        while (rise == 0 && ctl.cycle <= result_cycle + ATTEST_ALERT_DELAY + 2) begin
          if (ctl.alert_fatal === 1'b1) rise = ctl.cycle;
          @(posedge ctl.clk);
        end
      end
      begin
        wait_cycle(result_cycle + ATTEST_ALERT_DELAY - APB_SAMPLE_DELAY);
        apb.read(REG_ALERT_CAUSE, data);
      end
    join
    $display("[%0d] %s: deposit %0d fired in cycle %0d at ladder step %0d, result in cycle %0d, o_alert_fatal in cycle %0d",
             ctl.cycle, name, fault.attest_target, fault.attest_fired_cycle,
             fault.attest_fired_step, result_cycle, rise);
    igp_check::equal({name, ": mid-ladder deposit made"}, fault.attest_fired, 1'b1);
    igp_check::equal({name, ": deposits made"}, fault.attest_deposits,
                     fault.attest_target == DEPOSIT_ROW ? 4 : 3);
    check_codes(name, fault.attest_target == DEPOSIT_ROW ? ROW_PLAN_BAD : ALU_PLAN_BAD,
                fault.attest_target == DEPOSIT_ROW ? ROW_PLAN_GOOD : ALU_PLAN_GOOD);
    igp_check::equal($sformatf("%s: fatal causes %0d cycles after the result", name,
                               ATTEST_ALERT_DELAY), data & ATTEST_CAUSE_FATAL, ATTEST_CAUSE_FAULT);
    igp_check::require($sformatf("%s: o_alert_fatal in cycle %0d, result in cycle %0d", name, rise,
                                 result_cycle),
                       rise >= result_cycle && rise <= result_cycle + ATTEST_ALERT_DELAY);
    attest_request(ATTEST_DISARM);

    // The result stays in the queue through the zeroize
    wait_fault_zeroize(name, result_cycle);
    env.check_vault(name, 32'h0);
    attest_outcome(name, used);
    apb.read(REG_STATUS, data);
    igp_check::equal({name, ": STATUS.fatal"}, data[STATUS_FATAL], 1'b1);
    pop_check(name, opcode, ST_ERR_FAULT);
    check_out_expected(name);
    check_measure({name, ": kept by the fatal alert"}, exp.get({name, ".measure"}));
    env.write_label('0);
    env.push(OP_MEASURE, 3'd0, 4'd0, 4'd0, slverr);
    igp_check::equal({name, ": PSLVERR of a MEASURE push after the fault"}, slverr, 1'b1);
    env.push(opcode, 3'd0, 4'd0, 4'd0, slverr);
    igp_check::equal({name, ": PSLVERR of an attest push after the fault"}, slverr, 1'b1);

    // Reset ends the fatal state and clears M
    env.reset();
    fault.fatal_allowed = 1'b0;
    env.wait_wipe();
    env.configure();
    check_measure({name, ": after reset"}, '0);
    check_out({name, ": after reset"}, '0, '0);
  endtask

  // Tests

  task automatic attest_start(string record);
    attest_constants();
    env.command_limit = ATTEST_COMMAND_LIMIT;
    start_device(0);
    load_record(record);
    check_measure("reset", '0);
    check_out("reset", '0, '0);
  endtask

  // MEASURE bit for bit, refused after LOCK, kept over a zeroize, zero after reset,
  // and both attest commands refused without a root
  task test_measure();
    int unsigned write_cycle;
    logic [31:0] data;
    attest_start("nvm");
    attest_steps("pre");
    attest_command("held");
    attest_abort("zeroized", ATTEST_ZEROIZE);
    attest_command("after_zeroize");
    do_reconstruct("root");
    attest_command("with_root");
    zeroize(write_cycle);
    zeroize_outcome("idle zeroize", 0);
    check_measure("idle zeroize", exp.get("with_root.measure"));
    attest_command("no_root.key");
    attest_command("no_root.sign");
    attest_steps("locked");
    apb.read(REG_STATUS, data);
    igp_check::equal("locked: STATUS.locked", igp_regs::locked(data), 1'b1);
    env.reset();
    env.wait_wipe();
    env.configure();
    check_measure("after reset", '0);
    apb.read(REG_STATUS, data);
    igp_check::equal("after reset: STATUS.locked", igp_regs::locked(data), 1'b0);
    attest_command("after_reset");
    attest_abort("reset_mid", ATTEST_RESET);
    attest_command("last");
    igp_check::equal("measure: port groups active after the reset edge", mid_loud, 0);
    attest_report("measure");
  endtask

  // ATTEST_KEY after LOCK with the engine's draw held and ATTEST_OUT read while it
  // runs, then a refused MEASURE that leaves M and ATTEST_OUT, and a slot derived
  // before that is still served
  task test_attest_key();
    attest_start("nvm0");
    attest_steps("main");
    attest_command("key");
    attest_command("after");
    do_sideload("after.sideload");
    attest_report("attest_key");
  endtask

  // ATTEST_SIGN after LOCK, with M zero and a digest whose e is at least n, its seed
  // draw held and ATTEST_OUT read while it runs
  task test_attest_sign();
    attest_start("nvm0");
    attest_steps("main");
    attest_command("sign");
    attest_report("attest_sign");
  endtask

  // A deposit in the ladder, then a reconstruct and a derive after the reset
  task test_attest_fault(string what);
    attest_start("nvm0");
    attest_steps("main");
    attest_fault("fault");
    do_reconstruct("after");
    do_derive("after.derive");
    do_sideload("after.sideload");
    attest_report(what);
  endtask

  // A zeroize in the ladder of an ATTEST_SIGN that follows an ATTEST_KEY: M kept,
  // no root, and a signature of the model after a new reconstruct
  task test_attest_zeroize();
    attest_start("nvm0");
    attest_steps("main");
    attest_abort("run", ATTEST_ZEROIZE);
    attest_command("no_root");
    do_reconstruct("again");
    attest_command("after");
    attest_report("attest_zeroize");
  endtask

  // A one-cycle reset in the ladder: M zero, and a signature of the model after a new
  // reconstruct
  task test_attest_reset();
    attest_start("nvm0");
    attest_steps("main");
    attest_abort("run", ATTEST_RESET);
    do_reconstruct("again");
    attest_command("after");
    igp_check::equal("attest_reset: port groups active after the reset edge", mid_loud, 0);
    attest_report("attest_reset");
  endtask

  // Keys and signatures of one root over the digest, measurement and entropy sets
  task test_attest_long();
    attest_start("nvm0");
    attest_steps("main");
    attest_report("attest_long");
  endtask
