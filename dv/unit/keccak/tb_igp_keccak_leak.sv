// Keccak unit first-order leakage testbench

module tb_igp_keccak_leak;
  import igp_pkg::*;

  `include "leak_flops.svh"

  localparam int unsigned SECRET_LANES = KEY_W / LANE_W;
  localparam int unsigned MAX_CYCLES = 2048;
  localparam int unsigned AFTER_CYCLES = 2;
  localparam int unsigned OP_TIMEOUT = 5000;
  localparam int unsigned SEED_TIMEOUT = 1000;
  localparam int unsigned REPORT_REGISTERS = 12;
  localparam real FAMILY_RATE = 1.0e-3;
  localparam logic [KEY_W-1:0] FIXED_SECRET =
      256'h9e3779b97f4a7c15_f39cc0605cedc834_1082276bf3a27251_f86c6a11d0c18e95;

  import "DPI-C" function int leak_open(
    input int bits,
    input int cycles
  );
  import "DPI-C" function void leak_begin(
    input int group,
    input bit [LEAK_BITS-1:0] vector
  );
  import "DPI-C" function void leak_sample(input bit [LEAK_BITS-1:0] vector);
  import "DPI-C" function int leak_end();
  import "DPI-C" function int leak_group_runs(input int group);
  import "DPI-C" function void leak_report(
    input  int  cycles,
    input  real family_rate,
    output int  tests,
    output real threshold,
    output real max_t,
    output int  max_bit,
    output int  max_cycle,
    output int  failures,
    output int  overflow
  );
  import "DPI-C" function int leak_bit_tests(
    input int cycles,
    input int bit_index
  );
  import "DPI-C" function real leak_bit_max(
    input  int  cycles,
    input  int  bit_index,
    input  real limit,
    output int  cycle,
    output int  over
  );

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic start = 1'b0;
  keccak_mode_e mode = KM_KDF;
  logic busy;
  logic done;
  logic lane_valid = 1'b0;
  logic [LANE_W-1:0] lane_a = '0;
  logic [LANE_W-1:0] lane_b = '0;
  logic lane_last = 1'b0;
  logic lane_ready;
  logic key_valid;
  logic [KEY_W-1:0] key_a;
  logic [KEY_W-1:0] key_b;
  logic [TAG_W-1:0] tag;
  logic out_valid;
  logic [LANE_W-1:0] out_a;
  logic [LANE_W-1:0] out_b;
  logic fsm_err;

  logic seed = 1'b0;
  logic seed_done;
  logic seeded;
  logic ent_req;
  logic ent_ack;
  logic [31:0] ent_data = '0;
  logic [CHI_RAND_W-1:0] chi_rand;
  logic [REFRESH_W-1:0] refresh;
  logic generator_busy;
  logic generator_fsm_err;
  logic generator_check_err;

  int unsigned errors = 0;

  always #5 clk = ~clk;

  igp_keccak u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_clear     (clear),
      .i_start     (start),
      .i_mode      (mode),
      .o_busy      (busy),
      .o_done      (done),
      .i_lane_valid(lane_valid),
      .i_lane_a    (lane_a),
      .i_lane_b    (lane_b),
      .i_lane_last (lane_last),
      .o_lane_ready(lane_ready),
      .i_rand      (chi_rand),
      .o_key_valid (key_valid),
      .o_key_a     (key_a),
      .o_key_b     (key_b),
      .o_tag       (tag),
      .o_out_valid (out_valid),
      .o_out_a     (out_a),
      .o_out_b     (out_b),
      .o_fsm_err   (fsm_err)
  );

  igp_keystream u_keystream (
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
      .i_step     (busy),
      .o_chi_rand (chi_rand),
      .o_refresh  (refresh),
      .o_busy     (generator_busy),
      .o_check_err(generator_check_err),
      .o_fsm_err  (generator_fsm_err)
  );

  // Entropy source: a fresh random word whenever the generator asks
  assign ent_ack = ent_req;
  always @(posedge clk) begin
    ent_data <= $urandom();
  end

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  // Register and bit of a flat index into the flop vector
  function automatic string where(int unsigned index);
    for (int r = 0; r < LEAK_REGISTERS; r++) begin
      if ((index >= leak_first[r]) && (index < leak_first[r] + leak_bits[r])) begin
        return $sformatf("%s[%0d]", leak_name[r], index - leak_first[r]);
      end
    end
    return "none";
  endfunction

  // Clear, seed the generator and wait for it
  task automatic prepare(input int unsigned run);
    int unsigned waited;
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    seed  = 1'b1;
    @(negedge clk);
    seed   = 1'b0;
    waited = 0;
    while (!seed_done && (waited < SEED_TIMEOUT)) begin
      @(negedge clk);
      waited++;
    end
    if (!seed_done) begin
      $fatal(1, "run %0d: no seed done", run);
    end
    @(negedge clk);
  endtask

  // One KDF on the secret and an HMAC under K_tag, with every cycle's toggles counted
  task automatic one_run(input int unsigned run, input int group, input logic [KEY_W-1:0] secret,
                         output int unsigned length, output logic [KEY_W-1:0] root,
                         output logic [TAG_W-1:0] tag_seen);
    int unsigned sent;
    int unsigned cycles;
    int unsigned after;
    bit transfer;
    bit hmac;
    bit kdf_done;
    bit finished;
    logic [LANE_W-1:0] mask;

    prepare(run);
    sent = 0;
    cycles = 0;
    after = 0;
    hmac = 1'b0;
    kdf_done = 1'b0;
    finished = 1'b0;
    root = '0;
    mask = {$urandom(), $urandom()};

    leak_begin(group, leak_vector());
    start = 1'b1;
    mode  = KM_KDF;
    forever begin
      // Secret lanes as uniform shares, one fresh mask per lane
      lane_valid = !hmac && (sent < SECRET_LANES);
      lane_a = lane_valid ? (secret[sent*LANE_W+:LANE_W] ^ mask) : '0;
      lane_b = lane_valid ? mask : '0;
      lane_last = lane_valid && (sent == SECRET_LANES - 1);
      #1;
      transfer = lane_valid && lane_ready;
      @(negedge clk);
      start = 1'b0;
      leak_sample(leak_vector());
      cycles++;
      if (cycles > OP_TIMEOUT) begin
        $fatal(1, "run %0d: no end after %0d cycles", run, OP_TIMEOUT);
      end
      if (transfer) begin
        sent++;
        mask = {$urandom(), $urandom()};
      end
      if (key_valid) begin
        root = key_a ^ key_b;
      end
      if (fsm_err || generator_fsm_err) begin
        fail($sformatf("run %0d: control state not one-hot", run));
      end
      if (generator_check_err) begin
        fail($sformatf("run %0d: keystream check set", run));
      end

      // The HMAC starts once the unit is idle after the KDF's done
      if (finished) begin
        after++;
        if (after == AFTER_CYCLES) begin
          break;
        end
      end else if (done && hmac) begin
        finished = 1'b1;
      end else if (done) begin
        kdf_done = 1'b1;
      end else if (kdf_done && !hmac && !busy) begin
        hmac  = 1'b1;
        start = 1'b1;
        mode  = KM_HMAC;
      end
    end
    length = leak_end();
    tag_seen = tag;
    lane_valid = 1'b0;
    lane_last = 1'b0;
  endtask

  initial begin
    int unsigned runs;
    int unsigned run;
    int unsigned length;
    int unsigned first_length;
    int group;
    logic [KEY_W-1:0] secret;
    logic [KEY_W-1:0] root;
    logic [KEY_W-1:0] fixed_root;
    logic [TAG_W-1:0] tag_seen;
    logic [TAG_W-1:0] fixed_tag;
    bit have_fixed;
    int tests;
    real threshold;
    real max_t;
    int max_bit;
    int max_cycle;
    int failures;
    int overflow;
    int shown;
    int unsigned mismatches;

    if (!$value$plusargs("runs=%d", runs)) begin
      $fatal(1, "missing +runs=N, the runs of each group");
    end

    // The listed bits must be the declared registers
    for (int r = 0; r < LEAK_REGISTERS; r++) begin
      if (leak_declared_bits(r) != leak_bits[r]) begin
        $fatal(1, "%s: %0d bits declared, %0d listed", leak_name[r], leak_declared_bits(r),
               leak_bits[r]);
      end
    end
    if (leak_open(LEAK_BITS, MAX_CYCLES) != 0) begin
      $fatal(1, "no memory for the toggle counts");
    end
    $display("keccak_leak: %0d flip-flop bits in %0d registers, %0d runs in each group", LEAK_BITS,
             LEAK_REGISTERS, runs);
    $display("keccak_leak: u_dut.tag_r excluded, because it holds the plain tag, a public value");
    $display("keccak_leak: that depends on the secret by design");

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    run = 0;
    first_length = 0;
    have_fixed = 1'b0;
    mismatches = 0;
    while ((leak_group_runs(
        0
    ) < runs) || (leak_group_runs(
        1
    ) < runs)) begin
      // Group 0 takes the fixed secret, group 1 a random one
      group = $urandom_range(1);
      secret = group ? {$urandom(), $urandom(), $urandom(), $urandom(),
                        $urandom(), $urandom(), $urandom(), $urandom()} : FIXED_SECRET;
      one_run(run, group, secret, length, root, tag_seen);
      if (first_length == 0) begin
        first_length = length;
        $display("keccak_leak: %0d cycles from the KDF start to %0d cycles after the HMAC done",
                 length, AFTER_CYCLES);
      end
      if (length != first_length) begin
        fail($sformatf("run %0d took %0d cycles, the first %0d", run, length, first_length));
      end

      // The fixed secret gives one K_root and one tag in every run. A mismatch is
      // counted, not fatal, so that the statistics still run to the end
      if (group == 0) begin
        if (!have_fixed) begin
          fixed_root = root;
          fixed_tag  = tag_seen;
          have_fixed = 1'b1;
        end else if ((root != fixed_root) || (tag_seen != fixed_tag)) begin
          if (mismatches < 3) begin
            $display("keccak_leak: run %0d: the fixed secret gave another key or tag", run);
          end
          mismatches++;
        end
      end
      if (root == '0) begin
        if (mismatches < 3) begin
          $display("keccak_leak: run %0d: no key pulse in the KDF", run);
        end
        mismatches++;
      end
      run++;
      if (run % 500 == 0) begin
        $display("keccak_leak: %0d runs (fixed %0d, random %0d)", run, leak_group_runs(0),
                 leak_group_runs(1));
        $fflush();
      end
    end

    // Welch's t per bit and cycle
    leak_report(first_length, FAMILY_RATE, tests, threshold, max_t, max_bit, max_cycle, failures,
                overflow);
    $display("keccak_leak: %0d runs (fixed %0d, random %0d), %0d cycles, %0d bits", run,
             leak_group_runs(0), leak_group_runs(1), first_length, LEAK_BITS);
    $display(
        "keccak_leak: %0d tests, threshold |t| > %0.2f (two-sided, Bonferroni, family-wise %g)",
        tests, threshold, FAMILY_RATE);
    $display("keccak_leak: largest |t| %0.2f at %s in cycle %0d", max_t, where(max_bit), max_cycle);
    if (max_t >= 1.0e9) begin
      $display("keccak_leak: a |t| of 1e9 marks a bit that toggles alike in every run of a group,");
      $display("keccak_leak: but differently in the two groups");
    end

    // Tests made on each register
    for (int r = 0; r < LEAK_REGISTERS; r++) begin
      int register_tests;
      register_tests = 0;
      for (int b = 0; b < leak_bits[r]; b++) begin
        register_tests += leak_bit_tests(first_length, leak_first[r] + b);
      end
      $display("keccak_leak: %s: %0d bits, %0d tests", leak_name[r], leak_bits[r], register_tests);
    end
    if (overflow != 0) begin
      fail("toggle counters overflowed");
    end
    if (tests == 0) begin
      fail("no bit toggled differently between runs, so nothing was tested");
    end

    // Name every register with a bit over the threshold
    if (failures > 0) begin
      shown = 0;
      for (int r = 0; r < LEAK_REGISTERS; r++) begin
        int  over_bits;
        int  over_tests;
        real register_max;
        int  register_bit;
        int  register_cycle;
        over_bits = 0;
        over_tests = 0;
        register_max = -1.0;
        for (int b = 0; b < leak_bits[r]; b++) begin
          int  cycle;
          int  over;
          real t;
          t = leak_bit_max(first_length, leak_first[r] + b, threshold, cycle, over);
          if (over > 0) begin
            over_bits++;
            over_tests += over;
          end
          if (t > register_max) begin
            register_max   = t;
            register_bit   = b;
            register_cycle = cycle;
          end
        end
        if ((over_bits > 0) && (shown < REPORT_REGISTERS)) begin
          $display(
              "keccak_leak: %s: %0d bits over the threshold in %0d tests, largest |t| %0.2f at bit %0d in cycle %0d",
              leak_name[r], over_bits, over_tests, register_max, register_bit, register_cycle);
          shown++;
        end
      end
      fail($sformatf(
           "%0d tests over the threshold %0.2f, largest |t| %0.2f at %s in cycle %0d",
           failures,
           threshold,
           max_t,
           where(
               max_bit
           ),
           max_cycle
           ));
    end

    if (mismatches != 0) begin
      fail($sformatf("%0d runs with a wrong key or tag for the fixed secret", mismatches));
    end
    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $display("TEST PASSED: %0d tests, largest |t| %0.2f under %0.2f", tests, max_t, threshold);
    $finish;
  end

endmodule
