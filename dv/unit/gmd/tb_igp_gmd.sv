// GMD sequencer unit testbench

module tb_igp_gmd #(
    parameter int unsigned M = 6,
    parameter int unsigned POLY = 'h43,
    parameter int unsigned N = 47,
    parameter int unsigned T = 4,
    parameter int unsigned TRIALS = 5,
    parameter int unsigned ERASE_STEP = 2,
    parameter int unsigned MARGIN_BITS = 9,
    parameter int unsigned INDEX_W = 6
) ();

  localparam int unsigned NSYM = 2 * T;
  localparam int unsigned LEVELS = 2;
  localparam int unsigned RANK_DEPTH = ERASE_STEP * (TRIALS - 1);
  localparam int unsigned BUDGET = 800;
  localparam int unsigned WATCHDOG = 4_000_000;
  localparam int KIND_RUN = 0;
  localparam int KIND_CLEAR = 1;
  localparam int KIND_RESET = 2;
  localparam int AT_SYMBOLS1 = 0;
  localparam int AT_TRIALS1 = 1;
  localparam int AT_BETWEEN = 2;
  localparam int AT_SYMBOLS2 = 3;

  logic                            clk;
  logic                            rst_n;
  logic                            clear;
  logic                            start;
  logic                            busy;
  logic                            sym_valid;
  logic        [            M-1:0] sym;
  logic        [  MARGIN_BITS-1:0] margin;
  logic                            level_done;
  logic                            done;
  logic                            fail;
  logic        [LEVELS*TRIALS-1:0] trial_pass;
  logic        [      INDEX_W-1:0] cand_index;
  logic        [            M-1:0] cand_symbol;
  logic                            cand_bit;
  logic                            fsm_err;

  int unsigned                     cycle;
  int unsigned                     checks;
  int unsigned                     errors;
  int unsigned                     level_done_count;
  int unsigned                     done_count;
  logic        [            M-1:0] word             [LEVELS] [N];
  logic        [  MARGIN_BITS-1:0] margins          [LEVELS] [N];
  int                              gaps             [LEVELS] [N];
  logic        [            M-1:0] decoded1         [     N];
  logic                            decoded2         [     N];

  igp_gmd #(
      .M          (M),
      .POLY       (POLY),
      .N          (N),
      .T          (T),
      .TRIALS     (TRIALS),
      .ERASE_STEP (ERASE_STEP),
      .MARGIN_BITS(MARGIN_BITS),
      .INDEX_W    (INDEX_W)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_clear      (clear),
      .i_start      (start),
      .o_busy       (busy),
      .i_sym_valid  (sym_valid),
      .i_sym        (sym),
      .i_margin     (margin),
      .o_level_done (level_done),
      .o_done       (done),
      .o_fail       (fail),
      .o_trial_pass (trial_pass),
      .i_cand_index (cand_index),
      .o_cand_symbol(cand_symbol),
      .o_cand_bit   (cand_bit),
      .o_fsm_err    (fsm_err)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: no progress after %0d cycles", cycle);
    end
    if (rst_n && level_done) begin
      level_done_count <= level_done_count + 1;
    end
    if (rst_n && done) begin
      done_count <= done_count + 1;
    end
  end

  // Handshake checks
  a_no_fsm_err :
  assert property (@(posedge clk) disable iff (!rst_n) !fsm_err);

  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (done || level_done) |-> busy);

  a_symbol_busy :
  assert property (@(posedge clk) disable iff (!rst_n) sym_valid |-> busy);

  function automatic int read_token(int fd);
    int value;
    int count;
    count = $fscanf(fd, "%h", value);
    if (count != 1) begin
      $fatal(1, "vectors: unexpected end of file");
    end
    return value;
  endfunction

  task automatic check(string what, int got, int expected);
    checks++;
    if (got !== expected) begin
      errors++;
      $error("%s: got %0h, expected %0h", what, got, expected);
    end
  endtask

  task automatic pulse_start();
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
  endtask

  // Drive the first count symbols of a level with the case's gaps, the last one without a
  // gap. With read set, read the level-1 decoded word at the same index, as the feed does.
  task automatic feed(int level, int count, bit read, int c);
    for (int j = 0; j < count; j++) begin
      sym_valid <= 1'b1;
      sym <= word[level][j];
      margin <= margins[level][j];
      if (read) cand_index <= INDEX_W'(j);
      @(posedge clk);
      if (read) begin
        check($sformatf("case %0d level-1 symbol %0d in the level-2 feed", c, j), cand_symbol,
              decoded1[j]);
      end
      // Assign each signal once per time step, Verilator drops a second one
      if (j == count - 1 || gaps[level][j] != 0) begin
        sym_valid <= 1'b0;
        sym <= '0;
        margin <= '0;
      end
      if (j != count - 1) begin
        repeat (gaps[level][j]) @(posedge clk);
      end
    end
  endtask

  // A cleared or reset sequencer holds nothing of either word
  task automatic check_wiped(int c);
    check($sformatf("case %0d idle after abort", c), busy, 0);
    check($sformatf("case %0d fail after abort", c), fail, 0);
    check($sformatf("case %0d trial flags after abort", c), trial_pass, 0);
    for (int j = 0; j < N; j++) begin
      cand_index <= INDEX_W'(j);
      @(posedge clk);
      check($sformatf("case %0d symbol %0d after abort", c, j), cand_symbol, 0);
      check($sformatf("case %0d bit %0d after abort", c, j), cand_bit, 0);
    end
    check($sformatf("case %0d syndromes wiped", c), int'(u_dut.syndromes == '0), 1);
    check($sformatf("case %0d ranking wiped", c), int'(u_dut.ranking == '0), 1);
    check($sformatf("case %0d received word wiped", c), int'(u_dut.rx_r == '0), 1);
    check($sformatf("case %0d lambda wiped", c), int'(u_dut.u_dec.lambda_r == '0), 1);
    check($sformatf("case %0d omega wiped", c), int'(u_dut.u_dec.omega_r == '0), 1);
  endtask

  // Count cycles from the edge that takes a level's last symbol to its done pulse
  task automatic wait_level(int level, output int cycles);
    cycles = 0;
    while (!(level == 0 ? level_done : done)) begin
      @(posedge clk);
      cycles++;
    end
  endtask

  initial begin
    string path;
    int fd;
    int num_cases;
    int latency[LEVELS];
    int kind;
    int point;
    int abort;
    int back_to_back;
    int between;
    int cycles;
    int fail_expected;
    int pass_expected[LEVELS][TRIALS];
    int ranking_expected[LEVELS][RANK_DEPTH];
    int fails;
    int level_dones_expected;

    cycle = 0;
    checks = 0;
    errors = 0;
    level_done_count = 0;
    done_count = 0;
    fails = 0;
    level_dones_expected = 0;
    latency = '{-1, -1};
    rst_n = 1'b0;
    clear = 1'b0;
    start = 1'b0;
    sym_valid = 1'b0;
    sym = '0;
    margin = '0;
    cand_index = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "missing +vectors=FILE");
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    if (read_token(
            fd
        ) != M || read_token(
            fd
        ) != N || read_token(
            fd
        ) != NSYM || read_token(
            fd
        ) != TRIALS || read_token(
            fd
        ) != ERASE_STEP) begin
      $fatal(1, "vectors were written for another configuration");
    end
    num_cases = read_token(fd);
    $display("gmd: M=%0d N=%0d NSYM=%0d TRIALS=%0d ERASE_STEP=%0d, %0d decodes", M, N, NSYM,
             TRIALS, ERASE_STEP, num_cases);

    for (int c = 0; c < num_cases; c++) begin
      kind = read_token(fd);
      point = read_token(fd);
      abort = read_token(fd);
      back_to_back = read_token(fd);
      between = read_token(fd);
      for (int level = 0; level < LEVELS; level++) begin
        for (int j = 0; j < N; j++) word[level][j] = M'(read_token(fd));
        for (int j = 0; j < N; j++) margins[level][j] = MARGIN_BITS'(read_token(fd));
        for (int j = 0; j < N; j++) gaps[level][j] = read_token(fd);
      end
      for (int level = 0; level < LEVELS; level++) begin
        for (int t = 0; t < TRIALS; t++) pass_expected[level][t] = read_token(fd);
      end
      fail_expected = read_token(fd);
      for (int j = 0; j < N; j++) decoded1[j] = M'(read_token(fd));
      for (int j = 0; j < N; j++) decoded2[j] = 1'(read_token(fd));
      for (int level = 0; level < LEVELS; level++) begin
        for (int i = 0; i < RANK_DEPTH; i++) ranking_expected[level][i] = read_token(fd);
      end

      if (back_to_back == 0) begin
        repeat (2) @(posedge clk);
      end

      // Abort a first attempt at the case's point, then decode the words from the start
      if (kind != KIND_RUN) begin
        pulse_start();
        if (point == AT_SYMBOLS1) begin
          feed(0, abort, 1'b0, c);
        end else begin
          feed(0, N, 1'b0, c);
          if (point == AT_TRIALS1) begin
            repeat (abort) @(posedge clk);
          end else begin
            wait_level(0, cycles);
            @(posedge clk);
            if (point == AT_BETWEEN) begin
              repeat (abort) @(posedge clk);
            end else if (point == AT_SYMBOLS2) begin
              feed(1, abort, 1'b0, c);
            end else begin
              feed(1, N, 1'b0, c);
              repeat (abort) @(posedge clk);
            end
          end
        end
        check($sformatf("case %0d still busy before abort", c), busy, 1);
        if (point >= AT_BETWEEN) level_dones_expected++;
        if (kind == KIND_CLEAR) begin
          clear <= 1'b1;
          @(posedge clk);
          clear <= 1'b0;
        end else begin
          rst_n <= 1'b0;
          repeat (2) @(posedge clk);
          rst_n <= 1'b1;
        end
        @(posedge clk);
        check_wiped(c);
      end

      // Level 1
      pulse_start();
      feed(0, N, 1'b0, c);
      wait_level(0, cycles);
      if (latency[0] < 0) begin
        latency[0] = cycles;
        $display("gmd: level 1 done %0d cycles after its last symbol", latency[0]);
      end
      check($sformatf("case %0d level 1 latency", c), cycles, latency[0]);
      check($sformatf("case %0d level 1 within budget", c), int'(cycles < BUDGET), 1);
      for (int t = 0; t < TRIALS; t++) begin
        check($sformatf("case %0d level 1 trial %0d pass", c, t), trial_pass[t],
              pass_expected[0][t]);
      end
      for (int i = 0; i < RANK_DEPTH; i++) begin
        check($sformatf("case %0d level 1 ranking %0d", c, i), u_dut.ranking[i],
              ranking_expected[0][i]);
      end
      @(posedge clk);
      repeat (between) @(posedge clk);

      // Level 2, reading the level-1 word as the feed does
      feed(1, N, 1'b1, c);
      wait_level(1, cycles);
      if (latency[1] < 0) begin
        latency[1] = cycles;
        $display("gmd: level 2 done %0d cycles after its last symbol", latency[1]);
      end
      check($sformatf("case %0d level 2 latency", c), cycles, latency[1]);
      check($sformatf("case %0d level 2 within budget", c), int'(cycles < BUDGET), 1);
      check($sformatf("case %0d fail", c), fail, fail_expected);
      for (int level = 0; level < LEVELS; level++) begin
        for (int t = 0; t < TRIALS; t++) begin
          check($sformatf("case %0d level %0d trial %0d pass", c, level + 1, t),
                trial_pass[level*TRIALS+t], pass_expected[level][t]);
        end
      end
      for (int i = 0; i < RANK_DEPTH; i++) begin
        check($sformatf("case %0d level 2 ranking %0d", c, i), u_dut.ranking[i],
              ranking_expected[1][i]);
      end
      fails += fail_expected;
      level_dones_expected++;

      // Read both decoded words, the flags must hold meanwhile
      for (int j = 0; j < N; j++) begin
        cand_index <= INDEX_W'(j);
        @(posedge clk);
        check($sformatf("case %0d symbol %0d", c, j), cand_symbol, decoded1[j]);
        check($sformatf("case %0d bit %0d", c, j), cand_bit, decoded2[j]);
        check($sformatf("case %0d fail held", c), fail, fail_expected);
        check($sformatf("case %0d done once", c), done, 0);
      end
      if ((1 << INDEX_W) > N) begin
        cand_index <= INDEX_W'(N);
        @(posedge clk);
        check($sformatf("case %0d symbol past the word", c), cand_symbol, 0);
        check($sformatf("case %0d bit past the word", c), cand_bit, 0);
      end
      if (c % 10 == 0) begin
        $display("gmd: decode %0d of %0d, %0d checks", c, num_cases, checks);
      end
    end

    @(posedge clk);
    $fclose(fd);
    check("level-1 done pulses", level_done_count, level_dones_expected);
    check("done pulses", done_count, num_cases);
    $display("gmd: %0d decodes, %0d failed as the model says", num_cases, fails);
    $display("gmd: levels done %0d and %0d cycles after their last symbols", latency[0],
             latency[1]);
    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d of %0d checks", errors, checks);
    end
    $display("TEST PASSED: %0d checks", checks);
    $finish;
  end

endmodule
