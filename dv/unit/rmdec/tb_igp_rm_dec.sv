// RM soft decoder unit testbench

`ifndef RMDEC_M
`define RMDEC_M 6
`endif

module tb_igp_rm_dec;

  localparam int unsigned M = `RMDEC_M;
  localparam int unsigned POINTS = 1 << M;
  localparam int unsigned VALUE_W = M + 4;
  localparam int unsigned MARGIN_BITS = M + 3;
  localparam int unsigned SYMBOL_CYCLES = M * POINTS / 16;
  localparam int unsigned LEVEL2_CYCLES = POINTS / 16;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int EVENT_CLEAR = 1;
  localparam int EVENT_RESET = 2;

  logic clk;
  logic rst_n;
  logic clear;
  logic busy;
  logic level;
  logic feed_valid;
  logic [POINTS-1:0] feed_y;
  logic [2*POINTS-1:0] feed_cls;
  logic [M-1:0] feed_sym;
  logic feed_ready;
  logic sym_valid;
  logic [M-1:0] sym;
  logic [MARGIN_BITS-1:0] margin;
  logic fsm_err;

  initial begin
    clk = 1'b0;
  end

  always #5 clk = ~clk;

  igp_rm_dec #(
      .M(M),
      .BUTTERFLIES(8),
      .VALUE_W(VALUE_W),
      .MARGIN_BITS(MARGIN_BITS)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_clear     (clear),
      .i_level     (level),
      .o_busy      (busy),
      .i_feed_valid(feed_valid),
      .i_feed_y    (feed_y),
      .i_feed_cls  (feed_cls),
      .i_feed_sym  (feed_sym),
      .o_feed_ready(feed_ready),
      .o_sym_valid (sym_valid),
      .o_sym       (sym),
      .o_margin    (margin),
      .o_fsm_err   (fsm_err)
  );

  // Vectors
  int gaps[$];
  int kinds[$];
  int delays[$];
  bit levels[$];
  logic [POINTS-1:0] ys[$];
  logic [2*POINTS-1:0] classes[$];
  logic [M-1:0] symbols_in[$];
  logic [M-1:0] symbols[$];
  logic [MARGIN_BITS-1:0] margins[$];
  int total;

  task automatic load_vectors();
    string path;
    int fd;
    int gap;
    int kind;
    int delay;
    int vector_level;
    logic [POINTS-1:0] y;
    logic [2*POINTS-1:0] cls;
    logic [M-1:0] symbol_in;
    logic [M-1:0] symbol;
    logic [MARGIN_BITS-1:0] expected_margin;
    if (!$value$plusargs("vectors=%s", path)) path = "vectors.hex";
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb: cannot open %s", path);
    while ($fscanf(
        fd,
        "%h %h %h %h %h %h %h %h %h",
        gap,
        kind,
        delay,
        vector_level,
        y,
        cls,
        symbol_in,
        symbol,
        expected_margin
    ) == 9) begin
      gaps.push_back(gap);
      kinds.push_back(kind);
      delays.push_back(delay);
      levels.push_back(vector_level != 0);
      ys.push_back(y);
      classes.push_back(cls);
      symbols_in.push_back(symbol_in);
      symbols.push_back(symbol);
      margins.push_back(expected_margin);
    end
    $fclose(fd);
    total = gaps.size();
    if (total == 0) $fatal(1, "tb: no vectors in %s", path);
    $display("tb: M=%0d, %0d vectors from %s", M, total, path);
  endtask

  // Scoreboard state, written at the rising edge
  int errors;
  int cycle;
  int checks;
  int decoded[2];
  int dropped;
  int back_to_back[2];
  int latency[2];
  int last_output;
  int last_accept;
  int wait_cycles;
  bit chain;
  bit accepted;
  bit clear_seen;
  bit started;
  initial begin
    errors = 0;
    cycle = 0;
    checks = 0;
    decoded = '{0, 0};
    dropped = 0;
    back_to_back = '{0, 0};
    latency = '{-1, -1};
    last_output = -1;
    last_accept = -1;
    wait_cycles = 0;
    chain = 1'b0;
    accepted = 1'b0;
    clear_seen = 1'b0;
    started = 1'b0;
  end

  int pending_index[$];
  int pending_time [$];
  bit pending_chain[$];
  int offered = 0;

  // Count and report a mismatch
  task automatic fail(string text);
    errors++;
    $error("tb: %s", text);
  endtask

  // Cycles between back-to-back blocks at a level
  function automatic int spacing(bit at_level2);
    return at_level2 ? LEVEL2_CYCLES : SYMBOL_CYCLES;
  endfunction

  // Check that a clear left every datapath register at zero
  task automatic check_cleared();
    bit dirty;
    dirty = (dut.feed_y_r != '0) || (dut.feed_cls_r != '0) || (dut.feed_sym_r != '0);
    for (int point = 0; point < POINTS; point++) begin
      if (dut.ping_r[point] != '0 || dut.pong_r[point] != '0) dirty = 1'b1;
    end
    if (dut.u_top_two.low_r != '0 || dut.u_top_two.high_r != '0) dirty = 1'b1;
    for (int half = 0; half < 2; half++) begin
      if (dut.u_top_two.run_r[half] != '0) dirty = 1'b1;
      for (int group = 0; group < 2; group++) begin
        if (dut.u_top_two.group_r[half][group] != '0) dirty = 1'b1;
      end
    end
    if (dut.partial_r != '0 || dut.acc_r != '0 || dut.corr_bit_r != 1'b0 || dut.corr_mag_r != '0) begin
      dirty = 1'b1;
    end
    if (sym != '0 || margin != '0) dirty = 1'b1;
    if (dirty) fail($sformatf("datapath not zero after clear at cycle %0d", cycle));
    checks++;
  endtask

  // Compare an output with the oldest accepted block
  task automatic check_output();
    int index;
    int accept_time;
    int at;
    bit in_chain;
    if (pending_index.size() == 0) begin
      fail($sformatf("symbol %0h at cycle %0d with none expected", sym, cycle));
      return;
    end
    index = pending_index.pop_front();
    accept_time = pending_time.pop_front();
    in_chain = pending_chain.pop_front();
    at = int'(levels[index]);
    if (sym !== symbols[index] || margin !== margins[index]) begin
      fail($sformatf(
           "vector %0d at level %0d: symbol %0h margin %0d, expected symbol %0h margin %0d",
           index,
           at + 1,
           sym,
           margin,
           symbols[index],
           margins[index]
           ));
    end
    checks += 2;
    decoded[at]++;

    if (latency[at] < 0) begin
      latency[at] = cycle - accept_time;
      $display("tb: level %0d latency from acceptance to result is %0d cycles", at + 1,
               latency[at]);
    end else if (cycle - accept_time != latency[at]) begin
      fail($sformatf(
           "vector %0d took %0d cycles, earlier blocks of its level %0d",
           index,
           cycle - accept_time,
           latency[at]
           ));
    end
    checks++;

    if (in_chain) begin
      if (cycle - last_output != spacing(levels[index])) begin
        fail($sformatf(
             "vector %0d came %0d cycles after the previous block, expected %0d",
             index,
             cycle - last_output,
             spacing(
                 levels[index]
             )
             ));
      end
      checks++;
    end
    last_output = cycle;

    if ((decoded[0] + decoded[1]) % 100 == 0) begin
      $display("tb: %0d level-1 and %0d level-2 blocks decoded, cycle %0d", decoded[0], decoded[1],
               cycle);
    end
  endtask

  // Monitor, sampling at the rising edge
  initial begin
    forever begin
      @(posedge clk);

      // Busy covers exactly the blocks in flight, and counters rest at zero when idle
      if (rst_n === 1'b1 && busy !== (pending_index.size() != 0)) begin
        fail($sformatf(
             "busy %b with %0d blocks in flight at cycle %0d", busy, pending_index.size(), cycle));
      end
      if (rst_n === 1'b1 && !busy && (dut.row_r != '0 || dut.stage_r != '0 || dut.wait_r != '0)) begin
        fail($sformatf("counters not at rest while idle at cycle %0d", cycle));
      end
      if (rst_n === 1'b1 && fsm_err !== 1'b0) fail($sformatf("state error at cycle %0d", cycle));

      if (started && sym_valid === 1'b1) check_output();
      if (rst_n === 1'b1 && clear_seen) check_cleared();

      // Feed transfers
      accepted = (rst_n === 1'b1) && feed_valid && feed_ready;
      if (accepted && clear) begin
        dropped++;
        chain = 1'b0;
        wait_cycles = 0;
      end else if (accepted) begin
        if (chain) begin
          if (cycle - last_accept != spacing(level)) begin
            fail($sformatf(
                 "back-to-back feed accepted %0d cycles apart at level %0d, expected %0d",
                 cycle - last_accept,
                 level + 1,
                 spacing(
                     level
                 )
                 ));
          end
          checks++;
          back_to_back[level]++;
        end
        pending_index.push_back(offered);
        pending_time.push_back(cycle);
        pending_chain.push_back(chain);
        last_accept = cycle;
        chain = 1'b1;
        wait_cycles = 0;
      end else if (rst_n === 1'b1 && feed_valid) begin
        if (wait_cycles >= spacing(level)) begin
          fail($sformatf("feed waited over %0d cycles at cycle %0d", spacing(level), cycle));
        end
        wait_cycles++;
      end else begin
        chain = 1'b0;
        wait_cycles = 0;
      end

      // A clear or reset drops every block in flight
      if (clear || rst_n !== 1'b1) begin
        dropped += pending_index.size();
        pending_index.delete();
        pending_time.delete();
        pending_chain.delete();
        chain = 1'b0;
        last_output = -1;
      end
      clear_seen = (clear === 1'b1) && (rst_n === 1'b1);
      if (rst_n !== 1'b1) started = 1'b1;
      cycle++;
    end
  end

  // Feed handshake rules
  property p_valid_held;
    @(posedge clk) disable iff (rst_n !== 1'b1) feed_valid && !feed_ready |=> feed_valid;
  endproperty

  property p_data_stable;
    @(posedge clk) disable iff (rst_n !== 1'b1) feed_valid && !feed_ready |=> $stable(
        feed_y
    ) && $stable(
        feed_cls
    ) && $stable(
        feed_sym
    );
  endproperty

  a_valid_held :
  assert property (p_valid_held);
  a_data_stable :
  assert property (p_data_stable);
  // At RM(1,4) a level-2 block takes one cycle, so its results may follow each other
  a_result_pulse :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      sym_valid && (!level || LEVEL2_CYCLES > 1) |=> !sym_valid);

  // Driver, changing inputs at the falling edge
  int event_time [$];
  int event_kind [$];
  int gap_left;
  int reset_left;

  initial begin
    load_vectors();
    rst_n = 1'b0;
    clear = 1'b0;
    level = levels[0];
    feed_valid = 1'b0;
    feed_y = '0;
    feed_cls = '0;
    feed_sym = '0;
    reset_left = RESET_CYCLES;
    gap_left = gaps[0];

    forever begin
      @(negedge clk);

      // Move to the next vector after a transfer
      if (accepted) begin
        if (kinds[offered] != 0) begin
          event_time.push_back(cycle + delays[offered]);
          event_kind.push_back(kinds[offered]);
        end
        offered++;
        feed_valid = 1'b0;
        if (offered < total) gap_left = gaps[offered];
      end

      // Reset and clear events
      clear = 1'b0;
      if (reset_left > 0) reset_left--;
      rst_n = (reset_left == 0);
      for (int slot = event_time.size() - 1; slot >= 0; slot--) begin
        if (event_time[slot] == cycle) begin
          if (event_kind[slot] == EVENT_CLEAR) begin
            clear = 1'b1;
          end else if (event_kind[slot] == EVENT_RESET) begin
            rst_n = 1'b0;
            reset_left = RESET_CYCLES;
            feed_valid = 1'b0;
          end
          event_time.delete(slot);
          event_kind.delete(slot);
        end
      end

      // Change the level only once the decoder is idle
      if (offered < total && levels[offered] != level && !feed_valid) begin
        if (!busy && pending_index.size() == 0) level = levels[offered];
      end

      // Offer the next vector after its idle cycles
      if (!rst_n || offered >= total || levels[offered] != level) begin
        feed_valid = 1'b0;
      end else if (!feed_valid) begin
        if (gap_left > 0) begin
          gap_left--;
        end else begin
          feed_valid = 1'b1;
        end
      end
      if (feed_valid) begin
        feed_y   = ys[offered];
        feed_cls = classes[offered];
        feed_sym = symbols_in[offered];
      end else begin
        for (int bit_index = 0; bit_index < POINTS; bit_index++) begin
          feed_y[bit_index] = 1'($urandom_range(1, 0));
          feed_cls[2*bit_index+:2] = 2'($urandom_range(3, 0));
        end
        feed_sym = M'($urandom_range(POINTS - 1, 0));
      end

      // Finish once everything has left
      if (offered >= total && pending_index.size() == 0 && event_time.size() == 0 && rst_n && !busy) begin
        repeat (4) @(posedge clk);
        if (decoded[0] + decoded[1] + dropped != total) begin
          fail($sformatf(
               "%0d decoded and %0d dropped of %0d vectors", decoded[0] + decoded[1], dropped, total
               ));
        end
        if (back_to_back[0] < 40 || back_to_back[1] < 40) begin
          fail($sformatf(
               "only %0d and %0d back-to-back transfers at levels 1 and 2",
               back_to_back[0],
               back_to_back[1]
               ));
        end
        $display("tb: %0d level-1 and %0d level-2 blocks decoded, %0d dropped by clear or reset",
                 decoded[0], decoded[1], dropped);
        $display("tb: %0d and %0d back-to-back transfers, %0d and %0d cycles per block",
                 back_to_back[0], back_to_back[1], SYMBOL_CYCLES, LEVEL2_CYCLES);
        if (errors != 0) $fatal(1, "TEST FAILED: %0d errors in %0d checks", errors, checks);
        $display("TEST PASSED: %0d checks", checks);
        $finish;
      end
    end
  end

  // Watchdog
  initial begin
    int limit;
    wait (total > 0);
    limit = total * 4 * SYMBOL_CYCLES + 1000;
    repeat (limit) @(posedge clk);
    $fatal(1, "tb: watchdog expired after %0d cycles", limit);
  end

endmodule
