// RO agreement test

  // Model outcomes of a response: first passing level-1 trial 0 to 4, a decode that
  // fails at level 2 or at its tag, and a failed health test
  localparam int unsigned AGREE_FAILED = SPEC_TRIALS;
  localparam int unsigned AGREE_HEALTH = SPEC_TRIALS + 1;
  localparam int unsigned AGREE_OUTCOMES = SPEC_TRIALS + 2;
  localparam int unsigned AGREE_SHOWN = 8;
  localparam int unsigned AGREE_LEVELS = 3;
  localparam string AGREE_LEVEL_NAME[AGREE_LEVELS] = '{
      "lambda 0.0378",
      "lambda 0.8273",
      "lambda 0.0378 enrolled, 1.10 reconstructed"
  };

  // Words of the raw capture register, collected while raw_collect is set
  bit raw_collect = 1'b0;
  logic [31:0] raw_words[$];

  task automatic collect_raw_words();
    forever begin
      @(posedge ctl.clk);
      if (raw_collect && fault.raw_word !== '0) raw_words.push_back(fault.raw_word);
    end
  endtask

  // Write the five RO registers of a device and read them back
  task automatic write_ro_registers(string name);
    logic slverr;
    env.wait_idle();
    for (int unsigned r = 0; r < 5; r++) begin
      env.write_ro(RO_ADDR[r], exp.get({name, ".", RO_REG_NAME[r]}), slverr);
      igp_check::equal($sformatf("%s: PSLVERR of RO register %s", name, RO_REG_NAME[r]), slverr,
                       1'b0);
    end
    check_ro_registers(name, name);
  endtask

  // Compare the words the readout passed through the raw capture register with the
  // model's compare words. A zero word never shows in the register, so it is left
  // out of both lists.
  task automatic check_raw_words(string name, ref logic [31:0] expected_words[$],
                                 input int unsigned first, output int unsigned wrong);
    logic [31:0] expected[$];
    wrong = 0;
    for (int unsigned g = 0; g < SPEC_RO_GROUPS; g++)
      if (expected_words[first+g] != '0) expected.push_back(expected_words[first+g]);
    igp_check::equal({name, ": words in the raw capture register"}, raw_words.size(),
                     expected.size());
    foreach (expected[i]) begin
      if (i >= raw_words.size() || raw_words[i] !== expected[i]) begin
        if (wrong < AGREE_SHOWN)
          $display("%s: word %0d expected %08h seen %08h", name, i, expected[i],
                   i < raw_words.size() ? raw_words[i] : 32'hx);
        wrong++;
      end
    end
    igp_check::equal({name, ": reconstruct words differing from the model"}, wrong, 0);
  endtask

  // Enroll every device once, reconstruct it many times, and compare each result
  // with the model: status, record, words, vault and keys

  task test_ro_agree();
    int unsigned devices = exp.get_int("devices");
    int unsigned responses = exp.get_int("responses");
    logic [31:0] expected_words[$];
    int unsigned lengths[$];
    int unsigned outcomes[AGREE_LEVELS][AGREE_OUTCOMES];
    int unsigned device_outcomes[AGREE_OUTCOMES];
    int unsigned counted[AGREE_LEVELS];
    int unsigned trials_checked = 0;
    int unsigned words_checked = 0;
    int unsigned words_wrong = 0;
    int unsigned start_cycle;
    env.command_limit = RO_COMMAND_LIMIT;
    igp_read_words("rowords.hex", expected_words);
    igp_check::equal("ro_agree: model words", expected_words.size(), responses * SPEC_RO_GROUPS);
    fork
      watch_ro();
      collect_raw_words();
    join_none
    env.wait_wipe();
    ro_timing(PWR_OFF_RESET);
    set_base(RO_BASE);
    foreach (counted[s]) begin
      counted[s] = 0;
      foreach (outcomes[s][o]) outcomes[s][o] = 0;
    end

    for (int unsigned d = 0; d < devices; d++) begin
      string name = $sformatf("d%0d", d);
      int unsigned level = exp.get_int({name, ".level"});
      start_cycle = ctl.cycle;
      use_ro_device(d);
      write_ro_registers(name);
      ro_command({name, ".enroll"}, OP_ENROLL);
      env.ro.sigma = 48'(exp.get({name, ".sigma"}));
      foreach (device_outcomes[o]) device_outcomes[o] = 0;

      for (int unsigned r = 0; r < exp.get_int({name, ".responses"}); r++) begin
        string run = $sformatf("%s.r%0d", name, r);
        logic [7:0] status = exp.get({run, ".status"});
        int unsigned first = env.nvm.log.size();
        int unsigned wrong;
        int unsigned outcome;
        raw_words.delete();
        raw_collect = 1'b1;
        ro_command(run, OP_RECONSTRUCT);
        raw_collect = 1'b0;
        check_raw_words(run, expected_words, exp.get_int({run, ".words_at"}), wrong);
        words_checked += SPEC_RO_GROUPS;
        words_wrong += wrong;
        if (exp.has({run, ".trial"})) begin
          lengths.push_back(window_length(run, first));
          trials_checked++;
        end
        do_derive({run, ".derive"});
        do_sideload({run, ".sideload"});

        // Tally the model's outcome, which the status check holds the RTL to
        if (status == ST_OK) outcome = exp.get_int({run, ".trial"});
        else if (status == ST_ERR_HEALTH) outcome = AGREE_HEALTH;
        else outcome = AGREE_FAILED;
        outcomes[level][outcome]++;
        device_outcomes[outcome]++;
        counted[level]++;
      end
      $display("[%0d] ro_agree: device %0d of %0d (%s) done in %0d cycles, %0d windows so far",
               ctl.cycle, d + 1, devices, AGREE_LEVEL_NAME[level], ctl.cycle - start_cycle,
               lengths.size());
      $display("ro_agree: device %0d: passed at level-1 trial 0 to 4: %0d %0d %0d %0d %0d, decode or tag failed: %0d, health failed: %0d",
               d, device_outcomes[0], device_outcomes[1], device_outcomes[2], device_outcomes[3],
               device_outcomes[4], device_outcomes[AGREE_FAILED], device_outcomes[AGREE_HEALTH]);
    end

    // Counts of the run
    $display("ro_agree: %0d devices enrolled, %0d responses, %0d words compared, %0d differ, %0d decodes compared",
             devices, counted[0] + counted[1] + counted[2], words_checked, words_wrong,
             trials_checked);
    igp_check::equal("ro_agree: responses run", counted[0] + counted[1] + counted[2], responses);
    for (int unsigned s = 0; s < AGREE_LEVELS; s++)
      $display("ro_agree: %s: %0d responses, passed at level-1 trial 0 to 4: %0d %0d %0d %0d %0d, decode or tag failed: %0d, health failed: %0d",
               AGREE_LEVEL_NAME[s], counted[s], outcomes[s][0], outcomes[s][1], outcomes[s][2],
               outcomes[s][3], outcomes[s][4], outcomes[s][AGREE_FAILED],
               outcomes[s][AGREE_HEALTH]);
    check_windows("ro_agree", lengths);

    // The noisy level must fail a tag and pass after trial 0
    if (counted[AGREE_LEVELS-1] > 0) begin
      igp_check::require("ro_agree: noisy responses failing their tag",
                         outcomes[AGREE_LEVELS-1][AGREE_FAILED] > 0);
      igp_check::require("ro_agree: noisy responses passing after trial 0",
                         outcomes[AGREE_LEVELS-1][1] + outcomes[AGREE_LEVELS-1][2] +
                         outcomes[AGREE_LEVELS-1][3] + outcomes[AGREE_LEVELS-1][4] > 0);
    end
  endtask
