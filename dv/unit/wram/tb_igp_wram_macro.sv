// Work RAM testbench on the SRAM macro model

module tb_igp_wram_macro;
  import igp_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 60000;
  localparam int unsigned TRAFFIC_CYCLES = 3000;
  localparam int unsigned EVENT_FIRST = 600;
  localparam int unsigned EVENT_LAST = 2000;
  localparam int unsigned REQUEST_PERCENT = 35;
  localparam int unsigned HOT_ROWS = 8;
  localparam int unsigned RESET_CYCLES_MAX = 4;
  localparam int unsigned PROGRESS_CYCLES = 1000;

  // The interface guide gives the wipe as about 260 cycles. One row is written per
  // cycle, so a wipe shorter than the row count cannot have cleared every row.
  localparam int unsigned WIPE_MAX_CYCLES = 260;

  typedef logic [WRAM_ADDR_W-1:0] addr_t;
  typedef logic [WRAM_DATA_W-1:0] data_t;

  // Client behaviour
  typedef enum int unsigned {
    QUIET   = 0,
    TRAFFIC = 1,
    SWEEP   = 2,
    FILL    = 3
  } mode_e;

  // Event inside a traffic phase
  typedef enum int unsigned {
    NO_EVENT    = 0,
    WIPE_EVENT  = 1,
    RESET_EVENT = 2,
    DOUBLE_WIPE = 3,
    RANGE_EVENT = 4,
    RANGE_WIPE  = 5
  } event_e;

  logic clk;
  logic rst_n = 1'b0;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // The client driver takes the engine's turn last
  if (WC_PKA != NUM_WRAM_CLIENTS - 1) begin : g_engine_last
    $error("the engine must be the last work RAM client");
  end

  logic wipe = 1'b0;
  logic wipe_busy;
  logic range_wipe = 1'b0;
  logic [WRAM_ADDR_W-1:0] range_first = '0;
  logic [WRAM_ADDR_W-1:0] range_last = '0;
  logic range_busy;
  logic [NUM_WRAM_CLIENTS-1:0] req = '0;
  logic [NUM_WRAM_CLIENTS-1:0] we = '0;
  logic [NUM_WRAM_CLIENTS-1:0][WRAM_ADDR_W-1:0] addr = '0;
  logic [NUM_WRAM_CLIENTS-1:0][WRAM_DATA_W-1:0] wdata = '0;
  logic [NUM_WRAM_CLIENTS-1:0][WRAM_DATA_W-1:0] wmask = '0;
  logic [NUM_WRAM_CLIENTS-1:0] gnt;
  data_t rdata;
  logic busy;
  logic fsm_err;

  igp_wram dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_wipe       (wipe),
      .o_wipe_busy  (wipe_busy),
      .i_range_wipe (range_wipe),
      .i_range_first(range_first),
      .i_range_last (range_last),
      .o_range_busy (range_busy),
      .i_req        (req),
      .i_we         (we),
      .i_addr       (addr),
      .i_wdata      (wdata),
      .i_wmask      (wmask),
      .o_gnt        (gnt),
      .o_rdata      (rdata),
      .o_busy       (busy),
      .o_fsm_err    (fsm_err)
  );

  // Reference memory and expected state
  data_t ref_mem[WRAM_ROWS];
  logic wipe_active = 1'b0;
  int unsigned wipe_rows = 0;
  logic read_pending = 1'b0;
  data_t read_expect = '0;
  int unsigned read_client = 0;
  addr_t read_addr = '0;
  logic dout_known = 1'b0;
  data_t dout_expect = '0;
  logic range_active = 1'b0;
  logic range_flush = 1'b0;
  addr_t range_row = '0;
  addr_t range_end = '0;

  // Client state
  mode_e mode = QUIET;
  logic [NUM_WRAM_CLIENTS-1:0] granted = '0;
  int unsigned next_row[NUM_WRAM_CLIENTS];
  logic hold_through_wipe = 1'b1;

  // Counters
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned cycle;
  int unsigned grants[NUM_WRAM_CLIENTS];
  int unsigned masked_writes = 0;
  int unsigned reads = 0;
  int unsigned contended = 0;
  int unsigned waiting_in_wipe = 0;
  int unsigned wipes_done = 0;
  int unsigned waiting_in_range = 0;
  int unsigned ranges_done = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  // Draw a write mask from a mix of patterns
  function automatic data_t random_mask();
    data_t mask;
    unique case ($urandom_range(
        5
    ))
      0: mask = '1;
      1: mask = '0;
      2: mask = data_t'(1) << $urandom_range(WRAM_DATA_W - 1);
      3: begin
        mask = '0;
        for (int unsigned lane = 0; lane < WRAM_DATA_W / 8; lane++) begin
          if ($urandom_range(1) == 1) begin
            mask[lane*8+:8] = 8'hff;
          end
        end
      end
      default: mask = {$urandom(), $urandom()};
    endcase
    return mask;
  endfunction

  function automatic addr_t random_addr();
    if ($urandom_range(1) == 1) begin
      return addr_t'($urandom_range(HOT_ROWS - 1)) * addr_t'(31);
    end
    return addr_t'($urandom_range(WRAM_ROWS - 1));
  endfunction

  // Put a new request on one client
  function automatic void issue(int unsigned client, logic write, addr_t row, data_t data,
                                data_t mask);
    req[client] = 1'b1;
    we[client] = write;
    addr[client] = row;
    wdata[client] = data;
    wmask[client] = mask;
  endfunction

  // Drive garbage on an idle client, which the mux must ignore
  function automatic void idle(int unsigned client);
    req[client] = 1'b0;
    we[client] = ($urandom_range(1) == 1);
    addr[client] = addr_t'($urandom_range(WRAM_ROWS - 1));
    wdata[client] = {$urandom(), $urandom()};
    wmask[client] = {$urandom(), $urandom()};
  endfunction

  // Update every client for the new cycle, holding each request until its grant. The
  // engine runs alone during an attest command, so it issues only in a cycle in which no
  // other client holds a request, and no other client issues while it holds one.
  function automatic void drive();
    logic engine_waiting;
    logic others_busy;

    engine_waiting = req[WC_PKA] && !granted[WC_PKA];
    others_busy = 1'b0;
    // The engine is the last client, so the others are settled when its turn comes
    for (int unsigned client = 0; client < NUM_WRAM_CLIENTS; client++) begin
      if (req[client] && !granted[client]) begin
        others_busy |= (client != WC_PKA);
        continue;
      end
      granted[client] = 1'b0;
      idle(client);
      if ((client != WC_PKA) ? engine_waiting : others_busy) begin
        continue;
      end
      unique case (mode)
        TRAFFIC: begin
          if ($urandom_range(99) < REQUEST_PERCENT) begin
            if ($urandom_range(1) == 1) begin
              issue(client, 1'b1, random_addr(), {$urandom(), $urandom()}, random_mask());
            end else begin
              issue(client, 1'b0, random_addr(), {$urandom(), $urandom()}, {$urandom(), $urandom()
                    });
            end
          end
        end
        SWEEP: begin
          if (next_row[client] < WRAM_ROWS) begin
            issue(client, 1'b0, addr_t'(next_row[client]), {$urandom(), $urandom()}, {
                  $urandom(), $urandom()});
            next_row[client] += NUM_WRAM_CLIENTS;
          end
        end
        FILL: begin
          if (next_row[client] < WRAM_ROWS) begin
            issue(client, 1'b1, addr_t'(next_row[client]), {$urandom(), $urandom()} | data_t'(1),
                  '1);
            next_row[client] += NUM_WRAM_CLIENTS;
          end
        end
        default: ;
      endcase
      others_busy |= (client != WC_PKA) && req[client];
    end
  endfunction

  // Drop every request, as the clients do on reset or zeroize
  function automatic void drop_all();
    for (int unsigned client = 0; client < NUM_WRAM_CLIENTS; client++) begin
      granted[client] = 1'b0;
      idle(client);
    end
  endfunction

  // Check the combinational outputs and record the access the coming edge makes
  function automatic void evaluate();
    logic [NUM_WRAM_CLIENTS-1:0] expect_gnt;
    int unsigned winner;

    // Follow the wipe
    if (wipe_active) begin
      if (wipe_busy === 1'b0) begin
        checks++;
        if (wipe_rows < WRAM_ROWS) begin
          fail($sformatf("wipe ended after %0d row cycles, %0d rows exist", wipe_rows, WRAM_ROWS));
        end
        wipe_active = 1'b0;
        wipes_done++;
        $display("[%0d] wipe %0d finished after %0d row cycles", cycle, wipes_done, wipe_rows);
      end else if (wipe_busy !== 1'b1) begin
        fail($sformatf("wipe busy is %b", wipe_busy));
      end else if (wipe_rows > WIPE_MAX_CYCLES) begin
        $fatal(1, "wipe still busy after %0d row cycles", wipe_rows);
      end
    end else begin
      checks++;
      if (wipe_busy !== 1'b0) begin
        fail($sformatf("wipe busy is %b without a wipe", wipe_busy));
      end
    end

    // Follow the ranged wipe
    checks++;
    if (range_busy !== range_active) begin
      fail($sformatf("range busy is %b, expected %b", range_busy, range_active));
    end

    // Grant the lowest requesting client, and nobody while wiping
    expect_gnt = '0;
    if (!wipe_active && !range_active) begin
      expect_gnt = req & (~req + 1'b1);
    end
    checks++;
    if (gnt !== expect_gnt) begin
      fail($sformatf("requests %b: grant %b, expected %b", req, gnt, expect_gnt));
    end
    checks++;
    if (busy !== (wipe_active || range_active || (|req))) begin
      fail($sformatf(
           "busy %b with requests %b, wipe %b and ranged wipe %b",
           busy,
           req,
           wipe_active,
           range_active
           ));
    end
    checks++;
    if (fsm_err !== 1'b0) begin
      fail($sformatf("state error flag %b", fsm_err));
    end

    // Count the coverage
    if (!wipe_active && $countones(req) > 1) begin
      contended++;
    end
    if (wipe_active && (|req)) begin
      waiting_in_wipe++;
    end
    if (range_active && (|req)) begin
      waiting_in_range++;
    end

    // Apply the granted access to the reference memory
    if ($onehot(gnt)) begin
      winner = 0;
      for (int unsigned client = 0; client < NUM_WRAM_CLIENTS; client++) begin
        if (gnt[client]) begin
          winner = client;
        end
      end
      granted[winner] = 1'b1;
      grants[winner]++;
      if (we[winner]) begin
        ref_mem[addr[winner]] = (ref_mem[addr[winner]] & ~wmask[winner]) |
            (wdata[winner] & wmask[winner]);
        if (wmask[winner] != '1) begin
          masked_writes++;
        end
      end else begin
        read_pending = 1'b1;
        read_expect = ref_mem[addr[winner]];
        read_client = winner;
        read_addr = addr[winner];
        reads++;
      end
    end

    // Write the ranged wipe's row this cycle, or read its last row back at its end
    if (range_active && rst_n) begin
      if (range_flush) begin
        read_pending = 1'b1;
        read_expect = ref_mem[range_end];
        read_client = NUM_WRAM_CLIENTS;
        read_addr = range_end;
        range_active = 1'b0;
        range_flush = 1'b0;
        ranges_done++;
        $display("[%0d] ranged wipe %0d finished", cycle, ranges_done);
      end else begin
        ref_mem[range_row] = '0;
        if (range_row == range_end) begin
          range_flush = 1'b1;
        end else begin
          range_row++;
        end
      end
    end

    // Count the row written this cycle, then start a wipe on reset or request. A full
    // wipe takes over from a ranged one, and a ranged one waits for nothing else.
    if (wipe_active && rst_n && !wipe) begin
      wipe_rows++;
    end
    if (!rst_n || wipe) begin
      wipe_active = 1'b1;
      wipe_rows = 0;
      range_active = 1'b0;
      range_flush = 1'b0;
      for (int unsigned row = 0; row < WRAM_ROWS; row++) begin
        ref_mem[row] = '0;
      end
    end else if (range_wipe && !wipe_active) begin
      range_active = 1'b1;
      range_flush = 1'b0;
      range_row = range_first;
      range_end = range_last;
    end
  endfunction

  // Check the read data after the edge. The macro holds its output between reads,
  // so every later cycle is compared with the last read too.
  function automatic void check_rdata();
    if (read_pending) begin
      checks++;
      if (rdata !== read_expect) begin
        fail($sformatf(
             "client %0d read row %0d: %h, expected %h", read_client, read_addr, rdata, read_expect
             ));
      end
      read_pending = 1'b0;
      dout_known   = 1'b1;
      dout_expect  = read_expect;
    end else if (dout_known) begin
      checks++;
      if (rdata !== dout_expect) begin
        fail($sformatf("read data changed to %h without a read, held %h", rdata, dout_expect));
      end
    end
  endfunction

  // Run one clock cycle from the falling edge, after the inputs were set
  task automatic step();
    #1;
    evaluate();
    @(negedge clk);
    check_rdata();
    if ((cycle % PROGRESS_CYCLES) == 0) begin
      $display("[%0d] %0d checks, %0d reads, %0d masked writes, %0d contended cycles", cycle,
               checks, reads, masked_writes, contended);
    end
  endtask

  task automatic wait_quiet();
    mode = QUIET;
    while ((|req) || wipe_active || range_active) begin
      drive();
      step();
    end
  endtask

  // Read or write every row, each client taking every fourth row
  task automatic sweep(mode_e sweep_mode);
    for (int unsigned client = 0; client < NUM_WRAM_CLIENTS; client++) begin
      next_row[client] = client;
    end
    mode = sweep_mode;
    forever begin
      drive();
      if ((req == '0) && !wipe_active && !range_active) begin
        break;
      end
      step();
    end
    mode = QUIET;
  endtask

  // Reset in the current cycle, then hold it for a few more cycles
  task automatic reset_now();
    int unsigned hold;
    rst_n = 1'b0;
    step();
    drop_all();
    hold = $urandom_range(RESET_CYCLES_MAX);
    for (int unsigned count = 0; count < hold; count++) begin
      step();
    end
    rst_n = 1'b1;
  endtask

  // Request a wipe in a cycle that grants a read, so the read data must survive
  // the first wipe writes
  task automatic wipe_now();
    forever begin
      drive();
      #1;
      if ($onehot(gnt) && ((gnt & we) == '0)) begin
        break;
      end
      evaluate();
      @(negedge clk);
      check_rdata();
    end
    wipe = 1'b1;
    step();
    wipe = 1'b0;
    hold_through_wipe = ($urandom_range(1) == 1);
    if (!hold_through_wipe) begin
      drop_all();
    end
  endtask

  // Request a ranged wipe of random rows while the clients keep requesting
  task automatic range_now();
    range_first = addr_t'($urandom_range(WRAM_ROWS - 1));
    range_last  = addr_t'($urandom_range(WRAM_ROWS - 1, range_first));
    range_wipe  = 1'b1;
    drive();
    step();
    range_wipe = 1'b0;
    $display("[%0d] ranged wipe of rows %0d to %0d requested", cycle, range_first, range_last);
  endtask

  // Random traffic from all clients with one event in the middle
  task automatic traffic(event_e traffic_event);
    int unsigned event_cycle;
    event_cycle = $urandom_range(EVENT_LAST, EVENT_FIRST);
    $display("[%0d] traffic for %0d cycles, event %s at cycle %0d of it", cycle, TRAFFIC_CYCLES,
             traffic_event.name(), event_cycle);
    mode = TRAFFIC;
    for (int unsigned count = 0; count < TRAFFIC_CYCLES; count++) begin
      if (count == event_cycle) begin
        unique case (traffic_event)
          WIPE_EVENT: begin
            wipe_now();
            $display("[%0d] wipe requested, clients %s", cycle,
                     hold_through_wipe ? "hold their requests" : "drop their requests");
          end
          DOUBLE_WIPE: begin
            wipe_now();
            for (
                int unsigned wait_count = $urandom_range(300, 10); wait_count > 0; wait_count--
            ) begin
              mode = hold_through_wipe ? TRAFFIC : QUIET;
              drive();
              step();
            end
            wipe = 1'b1;
            drive();
            step();
            wipe = 1'b0;
            $display("[%0d] wipe requested again while wiping", cycle);
          end
          RESET_EVENT: begin
            drive();
            reset_now();
            $display("[%0d] reset released in mid-traffic", cycle);
          end
          RANGE_EVENT: begin
            range_now();
          end
          RANGE_WIPE: begin
            range_now();
            for (int unsigned wait_count = $urandom_range(8, 2); wait_count > 0; wait_count--) begin
              drive();
              step();
            end
            wipe = 1'b1;
            drive();
            step();
            wipe = 1'b0;
            $display("[%0d] full wipe requested during the ranged wipe", cycle);
          end
          default: ;
        endcase
        mode = TRAFFIC;
      end
      mode = (wipe_active && !hold_through_wipe) ? QUIET : TRAFFIC;
      drive();
      step();
    end
    hold_through_wipe = 1'b1;
    wait_quiet();
  endtask

  task automatic check_sweep(string title);
    int unsigned first_check;
    first_check = checks;
    sweep(SWEEP);
    wait_quiet();
    $display("[%0d] read back every row %s, %0d checks", cycle, title, checks - first_check);
  endtask

  task automatic fill();
    sweep(FILL);
    wait_quiet();
    $display("[%0d] wrote every row", cycle);
  endtask

  initial begin
    for (int unsigned client = 0; client < NUM_WRAM_CLIENTS; client++) begin
      grants[client]   = 0;
      next_row[client] = 0;
    end

    // Reset, then read the first wipe back with requests waiting during it
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    wipe_active = 1'b1;
    wipe_rows   = 0;
    for (int unsigned row = 0; row < WRAM_ROWS; row++) begin
      ref_mem[row] = '0;
    end
    rst_n = 1'b1;
    $display("[%0d] reset released", cycle);
    check_sweep("after the reset wipe");

    // Traffic with a wipe request in the middle
    fill();
    traffic(WIPE_EVENT);
    check_sweep("after traffic and a wipe");

    // Traffic with a reset in the middle
    fill();
    traffic(RESET_EVENT);
    check_sweep("after traffic and a reset");

    // Traffic with a wipe restarted while it runs
    fill();
    traffic(DOUBLE_WIPE);
    check_sweep("after traffic and a restarted wipe");

    // Traffic with a ranged wipe, then with a full wipe taking over from one
    fill();
    traffic(RANGE_EVENT);
    check_sweep("after traffic and a ranged wipe");
    fill();
    traffic(RANGE_WIPE);
    check_sweep("after a full wipe during a ranged wipe");

    // Plain traffic
    traffic(NO_EVENT);
    check_sweep("after plain traffic");

    // Require the coverage the checks above rely on
    for (int unsigned client = 0; client < NUM_WRAM_CLIENTS; client++) begin
      $display("client %0d: %0d grants", client, grants[client]);
      if (grants[client] == 0) begin
        fail($sformatf("client %0d never granted", client));
      end
    end
    $display("%0d reads, %0d masked writes, %0d contended cycles, %0d waiting in a wipe, %0d wipes",
             reads, masked_writes, contended, waiting_in_wipe, wipes_done);
    $display("%0d ranged wipes, %0d cycles waiting in one", ranges_done, waiting_in_range);
    if (contended == 0 || waiting_in_wipe == 0 || masked_writes == 0 || wipes_done < 5 ||
        ranges_done < 1 || waiting_in_range == 0) begin
      fail("traffic missed a case the checks rely on");
    end

    // Fold in the rules the macro model checked
    if (dut.u_ram.u_macro.rule_failures != 0) begin
      fail($sformatf("the macro model flagged %0d broken rules", dut.u_ram.u_macro.rule_failures));
    end

    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $display("TEST PASSED: %0d checks", checks);
    $finish;
  end

endmodule
