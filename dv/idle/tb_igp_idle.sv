// Idle toggle testbench

module tb_igp_idle;
  import igp_pkg::*;

  localparam int unsigned WINDOW_CYCLES = 10000;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned SETTLE_CYCLES = 32;
  localparam int unsigned WIPE_TIMEOUT = 2000;
  localparam int unsigned ACCESS_TIMEOUT = 64;
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned REPORT_CYCLES = 2500;
  localparam int unsigned PROBE_W = 96;

  // Output bits: APB, AHB, PUF SRAM, RO array and entropy, sideload, interrupt and alerts
  localparam int unsigned OUTPUTS_W = (32 + 2) + (32 + 2 + 1 + 3 + 3 + 4 + 1 + 32) +
      (1 + 1 + PUF_ADDR_W + PUF_WORD_W + 1) + (1 + RO_GROUP_W + 1 + 1 + RO_PAIR_W) + 1 +
      NUM_PORTS * (2 + KEY_W) + 3;

  // Register map
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_STATUS = 12'h004;
  localparam logic [31:0] EXPECTED_ID = 32'h49475001;
  localparam int unsigned STATUS_WIPE_BUSY = 10;

  // Privileged data access, and the idle transfer type
  localparam logic [2:0] PPROT_PRIV = 3'b001;
  localparam logic [1:0] HTRANS_IDLE = 2'b00;

`ifdef VERILATOR
  import "DPI-C" function void igp_idle_cov_start(input string path);
  import "DPI-C" function void igp_idle_cov_stop(input string path);
`endif

  logic clk;
  logic rst_n;

  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  logic [31:0] haddr;
  logic [1:0] htrans;
  logic hwrite;
  logic [2:0] hsize;
  logic [2:0] hburst;
  logic [3:0] hprot;
  logic hmastlock;
  logic [31:0] hwdata;

  logic puf_cs;
  logic puf_we;
  logic [PUF_ADDR_W-1:0] puf_addr;
  logic [PUF_WORD_W-1:0] puf_wdata;
  logic puf_pwr_req;
  logic ro_pwr_req;
  logic [RO_GROUP_W-1:0] ro_group;
  logic ro_run;
  logic ro_cs;
  logic [RO_PAIR_W-1:0] ro_pair;
  logic ent_req;

  logic [NUM_PORTS-1:0] sl_ack;
  logic [NUM_PORTS-1:0] sl_err;
  logic [NUM_PORTS-1:0][KEY_W-1:0] sl_key;

  logic irq;
  logic alert_fatal;
  logic alert_recov;

  // Wide signal with one toggling bit, which the counter checks
  // Only its toggle counts are read, never its value
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PROBE_W-1:0] wide_probe;
  /* verilator lint_on UNUSEDSIGNAL */

  int unsigned cycles;
  int unsigned checks;
  int unsigned errors;
  string toggle_file;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Quiet inputs: no APB select, no sideload, no entropy or power acknowledge
  igp_top u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cg_test_en (1'b0),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (pprot),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .o_haddr      (haddr),
      .o_htrans     (htrans),
      .o_hwrite     (hwrite),
      .o_hsize      (hsize),
      .o_hburst     (hburst),
      .o_hprot      (hprot),
      .o_hmastlock  (hmastlock),
      .o_hwdata     (hwdata),
      .i_hrdata     ('0),
      .i_hready     (1'b1),
      .i_hresp      (1'b0),
      .o_puf_cs     (puf_cs),
      .o_puf_we     (puf_we),
      .o_puf_addr   (puf_addr),
      .o_puf_wdata  (puf_wdata),
      .i_puf_rdata  ('0),
      .o_puf_pwr_req(puf_pwr_req),
      .i_puf_pwr_ack(1'b0),
      .o_ro_pwr_req (ro_pwr_req),
      .i_ro_pwr_ack (1'b0),
      .o_ro_group   (ro_group),
      .o_ro_run     (ro_run),
      .o_ro_cs      (ro_cs),
      .o_ro_pair    (ro_pair),
      .i_ro_rdata   ('0),
      .o_ent_req    (ent_req),
      .i_ent_ack    (1'b0),
      .i_ent_data   ('0),
      .i_sl_req     ('0),
      .i_sl_slot    ('0),
      .o_sl_ack     (sl_ack),
      .o_sl_err     (sl_err),
      .o_sl_key     (sl_key),
      .o_irq        (irq),
      .o_alert_fatal(alert_fatal),
      .o_alert_recov(alert_recov)
  );

  // Group every output, so one compare shows any port activity
  logic [OUTPUTS_W-1:0] outputs;

  assign outputs = {
    prdata,
    pready,
    pslverr,
    haddr,
    htrans,
    hwrite,
    hsize,
    hburst,
    hprot,
    hmastlock,
    hwdata,
    puf_cs,
    puf_we,
    puf_addr,
    puf_wdata,
    puf_pwr_req,
    ro_pwr_req,
    ro_group,
    ro_run,
    ro_cs,
    ro_pair,
    ent_req,
    sl_ack,
    sl_err,
    sl_key,
    irq,
    alert_fatal,
    alert_recov
  };

  // Read one register over APB, with the access phase held until ready
  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    int unsigned wait_cycles;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = addr;
    pprot = PPROT_PRIV;
    @(negedge clk);
    penable = 1'b1;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > ACCESS_TIMEOUT) begin
        $fatal(1, "APB read of 0x%03h got no ready in %0d cycles", addr, ACCESS_TIMEOUT);
      end
    end while (pready !== 1'b1);
    data = prdata;
    if (pslverr !== 1'b0) begin
      $error("APB read of 0x%03h returned an error", addr);
      errors++;
    end
    checks++;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    paddr = '0;
    pprot = '0;
  endtask

  // Check that the idle controls sit at their reset values
  task automatic check_quiet(input int unsigned cycle);
    if (htrans !== HTRANS_IDLE || puf_cs !== 1'b0 || puf_pwr_req !== 1'b0 || ro_pwr_req !== 1'b0 ||
        ro_run !== 1'b0 || ro_cs !== 1'b0 || ro_group !== '0 || ro_pair !== '0 ||
        ent_req !== 1'b0 || sl_ack !== '0 || sl_err !== '0 || sl_key !== '0 || pready !== 1'b0 ||
        pslverr !== 1'b0 || irq !== 1'b0 || alert_fatal !== 1'b0 || alert_recov !== 1'b0) begin
      $error(
          "Idle cycle %0d: htrans %b puf_cs %b pwr_req %b ro %b%b%b ent_req %b sl_ack %b irq %b alerts %b%b",
          cycle, htrans, puf_cs, puf_pwr_req, ro_pwr_req, ro_run, ro_cs, ent_req, sl_ack, irq,
          alert_fatal, alert_recov);
      errors++;
    end
    checks++;
  endtask

  // Cycle count
  initial cycles = 0;
  always @(posedge clk) cycles <= cycles + 1;

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "Watchdog expired after %0d cycles", WATCHDOG_CYCLES);
  end

  // Test sequence
  initial begin
    logic [31:0] data;
    logic [OUTPUTS_W-1:0] outputs_at_start;
    int unsigned release_cycle;

    if (!$value$plusargs("toggle_file=%s", toggle_file)) begin
      toggle_file = "idle_toggle.dat";
    end
    checks = 0;
    errors = 0;
    wide_probe = '0;

    // Hold reset with every input quiet. Assertions stay off until the first edge
    // has passed, because a check that looks back one edge would read the
    // power-up state there.
    $assertoff;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    @(negedge clk);
    $asserton;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    release_cycle = cycles;
    $display("Reset released at cycle %0d", release_cycle);

    // Use the register port once
    apb_read(ADDR_ID, data);
    if (data !== EXPECTED_ID) begin
      $error("ID reads 0x%08h, expected 0x%08h", data, EXPECTED_ID);
      errors++;
    end
    checks++;

    // Wait for the wipe after reset to end
    do begin
      apb_read(ADDR_STATUS, data);
      if (cycles - release_cycle > WIPE_TIMEOUT) begin
        $fatal(1, "STATUS.wipe_busy still set %0d cycles after reset", WIPE_TIMEOUT);
      end
    end while (data[STATUS_WIPE_BUSY] !== 1'b0);
    $display("Wipe ended by cycle %0d, STATUS 0x%08h", cycles - release_cycle, data);
    if (data !== '0) begin
      $error("STATUS after the wipe reads 0x%08h, expected 0", data);
      errors++;
    end
    checks++;

    // Let the register clock gate close after the last access
    repeat (SETTLE_CYCLES) @(negedge clk);

    // Open the window between clock edges
    outputs_at_start = outputs;
`ifdef VERILATOR
    igp_idle_cov_start(toggle_file);
    $display("Toggle counters cleared at cycle %0d, window of %0d cycles", cycles, WINDOW_CYCLES);
`else
    $display("Window of %0d cycles opened at cycle %0d, no toggle counting in this simulator",
             WINDOW_CYCLES, cycles);
`endif

    for (int unsigned cycle = 1; cycle <= WINDOW_CYCLES; cycle++) begin
      @(posedge clk);
      wide_probe[0] = ~wide_probe[0];
      @(negedge clk);
      check_quiet(cycle);
      if (outputs !== outputs_at_start) begin
        $error("Idle cycle %0d: an output changed", cycle);
        errors++;
      end
      checks++;
      if (cycle % REPORT_CYCLES == 0) begin
        $display("Idle cycle %0d of %0d", cycle, WINDOW_CYCLES);
      end
    end

    // Close the window before the next access
`ifdef VERILATOR
    igp_idle_cov_stop(toggle_file);
    $display("Toggle counts written to %s at cycle %0d", toggle_file, cycles);
`endif

    // Check the block is still idle and answers
    apb_read(ADDR_STATUS, data);
    if (data !== '0) begin
      $error("STATUS after the window reads 0x%08h, expected 0", data);
      errors++;
    end
    checks++;

    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $display("TEST PASSED: %0d checks", checks);
    $finish;
  end

endmodule
