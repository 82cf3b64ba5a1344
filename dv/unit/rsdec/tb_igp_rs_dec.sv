// RS decoder unit testbench

module tb_igp_rs_dec #(
    parameter int unsigned M = 6,
    parameter int unsigned POLY = 'h43,
    parameter int unsigned N = 47,
    parameter int unsigned T = 4,
    parameter int unsigned INDEX_W = 6
) ();

  localparam int unsigned NSYM = 2 * T;
  localparam int unsigned ERASE_W = $clog2(NSYM + 1);
  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int KIND_RUN = 0;
  localparam int KIND_CLEAR = 1;
  localparam int KIND_RESET = 2;

  logic                                   clk;
  logic                                   rst_n;
  logic                                   clear;
  logic                                   start;
  logic        [   NSYM-1:0][INDEX_W-1:0] erasures;
  logic        [ERASE_W-1:0]              erasure_count;
  logic                                   busy;
  logic                                   cand_valid;
  logic        [      M-1:0]              rx_sym;
  logic        [      M-1:0]              cand_sym;
  logic                                   done;
  logic                                   pass;
  logic                                   binary;
  logic                                   fsm_err;
  logic                                   syn_clear;
  logic                                   syn_valid;
  logic        [      M-1:0]              syn_sym;
  logic        [   NSYM-1:0][      M-1:0] syndromes;

  int unsigned                            cycle;
  int unsigned                            checks;
  int unsigned                            errors;
  int unsigned                            stream_index;
  int unsigned                            rx_index;
  logic        [      M-1:0]              word          [N];

  igp_rs_syndrome #(
      .M   (M),
      .POLY(POLY),
      .NSYM(NSYM)
  ) u_syndrome (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_clear    (syn_clear),
      .i_valid    (syn_valid),
      .i_sym      (syn_sym),
      .o_syndromes(syndromes)
  );

  igp_rs_dec #(
      .M      (M),
      .POLY   (POLY),
      .N      (N),
      .T      (T),
      .INDEX_W(INDEX_W)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_clear        (clear),
      .i_start        (start),
      .i_syndromes    (syndromes),
      .i_erasures     (erasures),
      .i_erasure_count(erasure_count),
      .o_busy         (busy),
      .o_cand_valid   (cand_valid),
      .i_rx_sym       (rx_sym),
      .o_cand_sym     (cand_sym),
      .o_done         (done),
      .o_pass         (pass),
      .o_binary       (binary),
      .o_fsm_err      (fsm_err)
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
  end

  // Serve the received symbol that the stream is correcting
  assign rx_sym = (rx_index < N) ? word[rx_index] : '0;

  // Handshake checks
  a_no_fsm_err :
  assert property (@(posedge clk) disable iff (!rst_n) !fsm_err);

  a_stream_only_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cand_valid |-> busy);

  a_pass_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) pass |-> done);

  a_binary_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) binary |-> done);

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

  task automatic feed_word();
    syn_clear <= 1'b1;
    @(posedge clk);
    syn_clear <= 1'b0;
    for (int j = 0; j < N; j++) begin
      syn_valid <= 1'b1;
      syn_sym   <= word[j];
      @(posedge clk);
      // Leave a gap now and then
      if (j % 7 == 3) begin
        syn_valid <= 1'b0;
        @(posedge clk);
      end
    end
    syn_valid <= 1'b0;
    syn_sym   <= '0;
    @(posedge clk);
  endtask

  task automatic pulse_start(int count, logic [NSYM-1:0][INDEX_W-1:0] positions);
    start         <= 1'b1;
    erasures      <= positions;
    erasure_count <= ERASE_W'(count);
    @(posedge clk);
    start         <= 1'b0;
    erasures      <= '0;
    erasure_count <= '0;
  endtask

  initial begin
    string path;
    int fd;
    int num_cases;
    int latency;
    int kind;
    int abort;
    int chain;
    int count;
    int pass_expected;
    int binary_expected;
    int cycles;
    logic [NSYM-1:0][INDEX_W-1:0] positions;
    logic [M-1:0] syndrome_expected[NSYM];
    logic [M-1:0] lambda_expected[NSYM+1];
    logic [M-1:0] omega_expected[NSYM];
    logic [M-1:0] cand_expected[N];

    cycle = 0;
    checks = 0;
    errors = 0;
    rx_index = N;
    latency = -1;
    rst_n = 1'b0;
    clear = 1'b0;
    start = 1'b0;
    erasures = '0;
    erasure_count = '0;
    syn_clear = 1'b0;
    syn_valid = 1'b0;
    syn_sym = '0;
    stream_index = N;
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
    if (read_token(fd) != M || read_token(fd) != N || read_token(fd) != NSYM) begin
      $fatal(1, "vectors were written for another code size");
    end
    num_cases = read_token(fd);
    $display("rsdec: M=%0d N=%0d NSYM=%0d, %0d cases", M, N, NSYM, num_cases);

    for (int c = 0; c < num_cases; c++) begin
      kind  = read_token(fd);
      abort = read_token(fd);
      chain = read_token(fd);
      count = read_token(fd);
      for (int i = 0; i < NSYM; i++) positions[i] = INDEX_W'(read_token(fd));
      for (int j = 0; j < N; j++) word[j] = M'(read_token(fd));
      for (int k = 0; k < NSYM; k++) syndrome_expected[k] = M'(read_token(fd));
      for (int i = 0; i <= NSYM; i++) lambda_expected[i] = M'(read_token(fd));
      for (int k = 0; k < NSYM; k++) omega_expected[k] = M'(read_token(fd));
      for (int j = 0; j < N; j++) cand_expected[j] = M'(read_token(fd));
      pass_expected   = read_token(fd);
      binary_expected = read_token(fd);

      if (chain == 0) begin
        feed_word();
      end
      for (int k = 0; k < NSYM; k++) begin
        check($sformatf("case %0d syndrome %0d", c, k + 1), syndromes[k], syndrome_expected[k]);
      end

      // Abort a first attempt, then run the trial from the start
      if (kind == KIND_CLEAR || kind == KIND_RESET) begin
        pulse_start(count, positions);
        repeat (abort) @(posedge clk);
        if (kind == KIND_CLEAR) begin
          clear <= 1'b1;
          @(posedge clk);
          clear <= 1'b0;
        end else begin
          rst_n <= 1'b0;
          repeat (2) @(posedge clk);
          rst_n <= 1'b1;
          @(posedge clk);
          feed_word();
        end
        @(posedge clk);
        check($sformatf("case %0d idle after abort", c), busy, 0);
        check($sformatf("case %0d lambda wiped", c), int'(u_dut.lambda_r == '0), 1);
        check($sformatf("case %0d omega wiped", c), int'(u_dut.omega_r == '0), 1);
      end

      pulse_start(count, positions);
      stream_index = 0;
      rx_index <= 0;
      cycles = 1;
      while (!done) begin
        // Lambda and Omega as Berlekamp-Massey leaves them
        if (u_dut.state_q[u_dut.ST_LOAD]) begin
          for (int i = 0; i <= NSYM; i++) begin
            check($sformatf("case %0d lambda %0d", c, i), u_dut.lambda_r[i], lambda_expected[i]);
          end
          for (int k = 0; k < NSYM; k++) begin
            check($sformatf("case %0d omega %0d", c, k), u_dut.omega_r[k], omega_expected[k]);
          end
        end
        if (cand_valid) begin
          if (stream_index >= N) begin
            errors++;
            $error("case %0d: more than %0d corrected symbols", c, N);
          end else begin
            check($sformatf("case %0d symbol %0d", c, stream_index), cand_sym,
                  cand_expected[stream_index]);
          end
          stream_index++;
          rx_index <= stream_index;
        end
        @(posedge clk);
        cycles++;
      end
      check($sformatf("case %0d stream length", c), stream_index, N);
      check($sformatf("case %0d pass", c), pass, pass_expected);
      check($sformatf("case %0d binary", c), binary, binary_expected);
      if (latency < 0) begin
        latency = cycles;
        $display("rsdec: trial latency %0d cycles from start to done", latency);
      end
      check($sformatf("case %0d latency", c), cycles, latency);
      rx_index <= N;
      if (c % 10 == 0) begin
        $display("rsdec: case %0d of %0d, %0d checks", c, num_cases, checks);
      end
    end

    @(posedge clk);
    $fclose(fd);
    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d of %0d checks", errors, checks);
    end
    $display("TEST PASSED: %0d checks", checks);
    $finish;
  end

endmodule
