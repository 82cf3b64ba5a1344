// Igil-PUF top-level testbench

`timescale 1ns / 1ps

module tb_igp_top;
  import igp_pkg::*;
  import igp_tb_pkg::*;

  localparam real CLK_HALF_NS = 6.25;
  localparam int unsigned WATCHDOG_DEFAULT = 3_000_000;

  logic clk = 1'b0;
  always #(CLK_HALF_NS) clk = ~clk;

  igp_ctl_if ctl (.clk(clk));
  igp_apb_if apb (.clk(clk));
  igp_ahb_if ahb (.clk(clk));
  igp_puf_if puf (.clk(clk));
  igp_ro_if ro (.clk(clk));
  igp_ent_if ent (.clk(clk));
  igp_sl_if sl (.clk(clk));

  // Sideload buses packed for the ports
  logic [NUM_PORTS-1:0] sl_req;
  logic [NUM_PORTS-1:0][SLOT_W-1:0] sl_slot;
  logic [NUM_PORTS-1:0] sl_ack;
  logic [NUM_PORTS-1:0] sl_err;
  logic [NUM_PORTS-1:0][KEY_W-1:0] sl_key;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_sl
    assign sl_req[p]  = sl.req[p];
    assign sl_slot[p] = sl.slot[p];
    assign sl.ack[p]  = sl_ack[p];
    assign sl.err[p]  = sl_err[p];
    assign sl.key[p]  = sl_key[p];
  end

  igp_top u_dut (
      .i_clk        (clk),
      .i_rst_n      (ctl.rst_n),
      .i_cg_test_en (ctl.cg_test_en),
      .i_psel       (apb.psel),
      .i_penable    (apb.penable),
      .i_pwrite     (apb.pwrite),
      .i_paddr      (apb.paddr),
      .i_pwdata     (apb.pwdata),
      .i_pstrb      (apb.pstrb),
      .i_pprot      (apb.pprot),
      .o_prdata     (apb.prdata),
      .o_pready     (apb.pready),
      .o_pslverr    (apb.pslverr),
      .o_haddr      (ahb.haddr),
      .o_htrans     (ahb.htrans),
      .o_hwrite     (ahb.hwrite),
      .o_hsize      (ahb.hsize),
      .o_hburst     (ahb.hburst),
      .o_hprot      (ahb.hprot),
      .o_hmastlock  (ahb.hmastlock),
      .o_hwdata     (ahb.hwdata),
      .i_hrdata     (ahb.hrdata),
      .i_hready     (ahb.hready),
      .i_hresp      (ahb.hresp),
      .o_puf_cs     (puf.cs),
      .o_puf_we     (puf.we),
      .o_puf_addr   (puf.addr),
      .o_puf_wdata  (puf.wdata),
      .i_puf_rdata  (puf.rdata),
      .o_puf_pwr_req(puf.pwr_req),
      .i_puf_pwr_ack(puf.pwr_ack),
      .o_ro_pwr_req (ro.pwr_req),
      .i_ro_pwr_ack (ro.pwr_ack),
      .o_ro_group   (ro.group),
      .o_ro_run     (ro.run),
      .o_ro_cs      (ro.cs),
      .o_ro_pair    (ro.pair),
      .i_ro_rdata   (ro.rdata),
      .o_ent_req    (ent.req),
      .i_ent_ack    (ent.ack),
      .i_ent_data   (ent.data),
      .i_sl_req     (sl_req),
      .i_sl_slot    (sl_slot),
      .o_sl_ack     (sl_ack),
      .o_sl_err     (sl_err),
      .o_sl_key     (sl_key),
      .o_irq        (ctl.irq),
      .o_alert_fatal(ctl.alert_fatal),
      .o_alert_recov(ctl.alert_recov)
  );

  `include "igp_fault_hooks.svh"

  // Run the selected test
  igp_env env;
  igp_top_test test;
  string test_name;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=NAME given");
    env = new(ctl, apb, ahb, puf, ro, ent, sl);
    test = new(env);
    test.fault = fault;
    env.start();
    test.run(test_name);
    if (igp_check::errors == 0) $display("TEST PASSED: %0d checks", igp_check::checks);
    else $display("TEST FAILED: %0d of %0d checks", igp_check::errors, igp_check::checks);
    $finish;
  end

  // Stop a hung run
  int unsigned watchdog_cycles;
  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = WATCHDOG_DEFAULT;
  end
  always @(posedge clk) begin
    if (ctl.cycle > watchdog_cycles) $fatal(1, "watchdog expired after %0d cycles", ctl.cycle);
  end

  // Hold every assertion off until the internal reset is applied. The block registers
  // i_rst_n before its units use it, so at the first edge with the port reset low the
  // units still see the power-up value of their reset copy.
  initial begin
    $assertoff;
    do @(posedge clk); while (ctl.rst_n !== 1'b0);
    @(negedge clk);
    $asserton;
  end

  // Checks start after two reset edges, once every $past value is defined
  logic reset_seen = 1'b0;
  logic started = 1'b0;
  always @(posedge clk) begin
    if (ctl.rst_n === 1'b0) reset_seen <= 1'b1;
    started <= reset_seen;
  end

  // AHB transfer tracking for the address and data checks
  logic [31:0] ahb_last_addr = '0;
  logic ahb_write_phase = 1'b0;
  always @(posedge clk) begin
    if (!ctl.rst_n) begin
      ahb_write_phase <= 1'b0;
    end else if (ahb.hready) begin
      ahb_write_phase <= ahb.htrans[1] && ahb.hwrite;
      if (ahb.htrans[1]) ahb_last_addr <= ahb.haddr;
    end
  end

  // The block takes i_rst_n one cycle late, so the ports are quiet in the two cycles
  // after each cycle with it low: the internal reset, then the units' reset values
  logic [1:0] reset_recent = '0;
  logic reset_late;
  always @(posedge clk) reset_recent <= {reset_recent[0], ctl.rst_n !== 1'b1};
  assign reset_late = |reset_recent;

  // APB
  a_apb_reset_ready :
  assert property (@(posedge clk) disable iff (!started) reset_late |-> !apb.pready && !apb.pslverr);
  a_apb_error_ready :
  assert property (@(posedge clk) disable iff (!started) apb.pslverr |-> apb.pready);
  a_apb_ready_access :
  assert property (@(posedge clk) disable iff (!started) apb.pready |-> apb.psel && apb.penable);

  // AHB-Lite
  a_ahb_reset_idle :
  assert property (@(posedge clk) disable iff (!started) reset_late |-> ahb.htrans == HTRANS_IDLE);
  a_ahb_no_busy :
  assert property (@(posedge clk) disable iff (!started) ahb.htrans != HTRANS_BUSY);
  a_ahb_control :
  assert property (@(posedge clk) disable iff (!started)
    ahb.htrans != HTRANS_IDLE |-> ahb.hsize == 3'b010 && ahb.hprot == 4'b0011 &&
    (ahb.hburst == HBURST_INCR16 || ahb.hburst == HBURST_INCR8));
  a_ahb_no_lock :
  assert property (@(posedge clk) disable iff (!started) !ahb.hmastlock);
  a_ahb_hold :
  assert property (@(posedge clk) disable iff (!started)
    $past(ctl.rst_n && !ahb.hready && !ahb.hresp && ahb.htrans != HTRANS_IDLE) && ctl.rst_n
    |-> ahb.haddr == $past(ahb.haddr) && ahb.htrans == $past(ahb.htrans) &&
        ahb.hwrite == $past(ahb.hwrite) && ahb.hburst == $past(ahb.hburst));
  a_ahb_wdata_hold :
  assert property (@(posedge clk) disable iff (!started)
    $past(ctl.rst_n && ahb_write_phase && !ahb.hready) && ctl.rst_n |-> ahb.hwdata == $past(ahb.hwdata));
  a_ahb_seq_increment :
  assert property (@(posedge clk) disable iff (!started)
    ctl.rst_n && ahb.htrans == HTRANS_SEQ |-> ahb.haddr == ahb_last_addr + 32'd4);
  a_ahb_no_1k_cross :
  assert property (@(posedge clk) disable iff (!started)
    ctl.rst_n && ahb.htrans == HTRANS_SEQ |-> ahb.haddr[31:10] == ahb_last_addr[31:10]);
  a_ahb_idle_between :
  assert property (@(posedge clk) disable iff (!started)
    ctl.rst_n && ahb.htrans == HTRANS_NONSEQ |-> $past(ahb.htrans) != HTRANS_SEQ);
  a_ahb_error_idle :
  assert property (@(posedge clk) disable iff (!started)
    ctl.rst_n && ahb.hresp && !ahb.hready |=> !ctl.rst_n || ahb.htrans == HTRANS_IDLE);

  // PUF SRAM and power switch
  a_puf_reset :
  assert property (@(posedge clk) disable iff (!started)
    reset_late |-> !puf.pwr_req && !puf.cs && !puf.we && puf.wdata == '0);
  a_puf_cs_powered :
  assert property (@(posedge clk) disable iff (!started) puf.cs |-> puf.pwr_req && puf.pwr_ack);
  a_puf_we_with_cs :
  assert property (@(posedge clk) disable iff (!started) puf.we |-> puf.cs);
  a_puf_wdata_zero :
  assert property (@(posedge clk) disable iff (!started) !(puf.cs && puf.we) |-> puf.wdata == '0);
  a_puf_write_powered :
  assert property (@(posedge clk) disable iff (!started)
    puf.cs && puf.we |-> puf.pwr_req && puf.pwr_ack);
  a_puf_addr_range :
  assert property (@(posedge clk) disable iff (!started) puf.cs |-> puf.addr < 8'(SPEC_PUF_WORDS));
  a_puf_request_after_off :
  assert property (@(posedge clk) disable iff (!started) $rose(puf.pwr_req) |-> !puf.pwr_ack);
  a_puf_ack_with_request :
  assert property (@(posedge clk) disable iff (!started)
    $rose(puf.pwr_ack) |-> puf.pwr_req || puf.ack_free);

  // Ring-oscillator array and power switch
  a_ro_reset :
  assert property (@(posedge clk) disable iff (!started)
    reset_late |-> !ro.pwr_req && !ro.run && !ro.cs && ro.group == '0 && ro.pair == '0);
  a_ro_run_cs :
  assert property (@(posedge clk) disable iff (!started) !(ro.run && ro.cs));
  a_ro_cs_powered :
  assert property (@(posedge clk) disable iff (!started) ro.cs |-> ro.pwr_req && ro.pwr_ack);
  a_ro_run_powered :
  assert property (@(posedge clk) disable iff (!started) ro.run |-> ro.pwr_req && ro.pwr_ack);
  a_ro_group_range :
  assert property (@(posedge clk) disable iff (!started) ro.group < 8'(SPEC_RO_GROUPS));
  a_ro_idle_zero :
  assert property (@(posedge clk) disable iff (!started) !ro.pwr_req |-> !ro.run && !ro.cs);
  a_ro_request_after_off :
  assert property (@(posedge clk) disable iff (!started) $rose(ro.pwr_req) |-> !ro.pwr_ack);
  a_ro_ack_with_request :
  assert property (@(posedge clk) disable iff (!started)
    $rose(ro.pwr_ack) |-> ro.pwr_req || ro.ack_free);
  a_ro_one_domain :
  assert property (@(posedge clk) disable iff (!started) !(ro.pwr_req && puf.pwr_req));

  // Off-time of both power switches, checked at the ports in every test. After every
  // fall of a request, the request rises again only once the synchronized acknowledge
  // has been low, with the request low, for PWR_OFF consecutive cycles (Off-time). The
  // block takes each acknowledge through a two-flop synchronizer (PUF SRAM and power
  // switch, step 2; the RO switch follows the same rules), so the synchronized
  // acknowledge of cycle k is the port acknowledge sampled at the edge that ends cycle
  // k - 2: a rise in cycle r needs r - f >= PWR_OFF + 2, f being the first cycle whose
  // edge samples the port acknowledge low. The counts are those cycles, on the
  // testbench clock. They restart in every cycle with i_rst_n low, and the copy of the
  // synchronizer is cleared by the internal reset, one edge later, as the block's may
  // be. The block restarts its own count at that internal reset, so these counts are
  // never below the block's. PWR_OFF follows the accepted APB writes and is back at
  // its reset value in reset; the rise in cycle r is held to the value of cycle r - 1,
  // the one in force when the request is about to rise.
  localparam int unsigned PWR_SYNC_FLOPS = 2;
  localparam int unsigned OFF_COUNT_MAX = 32'h00ff_ffff;
  localparam logic [9:0] PWR_OFF_WORD = REG_PWR_OFF[11:2];
  logic rst_internal_n = 1'b0;
  logic [PWR_SYNC_FLOPS-1:0] puf_ack_sync = '0;
  logic [PWR_SYNC_FLOPS-1:0] ro_ack_sync = '0;
  int unsigned puf_off_count = 0;
  int unsigned ro_off_count = 0;
  logic [15:0] pwr_off_now = PWR_OFF_RESET;
  logic [15:0] pwr_off_before = PWR_OFF_RESET;
  logic puf_req_seen = 1'b0;
  logic ro_req_seen = 1'b0;
  int unsigned puf_rises = 0;
  int unsigned ro_rises = 0;
  int puf_least_slack = 32'h7fff_ffff;
  int ro_least_slack = 32'h7fff_ffff;

  always @(posedge clk) begin
    rst_internal_n <= ctl.rst_n === 1'b1;
    if (rst_internal_n !== 1'b1) begin
      puf_ack_sync <= '0;
      ro_ack_sync <= '0;
    end else begin
      puf_ack_sync <= {puf_ack_sync[PWR_SYNC_FLOPS-2:0], puf.pwr_ack === 1'b1};
      ro_ack_sync <= {ro_ack_sync[PWR_SYNC_FLOPS-2:0], ro.pwr_ack === 1'b1};
    end
    if (ctl.rst_n !== 1'b1 || puf.pwr_req !== 1'b0 || puf_ack_sync[PWR_SYNC_FLOPS-1])
      puf_off_count <= 0;
    else if (puf_off_count < OFF_COUNT_MAX) puf_off_count <= puf_off_count + 1;
    if (ctl.rst_n !== 1'b1 || ro.pwr_req !== 1'b0 || ro_ack_sync[PWR_SYNC_FLOPS-1])
      ro_off_count <= 0;
    else if (ro_off_count < OFF_COUNT_MAX) ro_off_count <= ro_off_count + 1;

    // PWR_OFF as the register holds it, [15:0] with byte strobes
    if (ctl.rst_n !== 1'b1) begin
      pwr_off_now <= PWR_OFF_RESET;
    end else if (apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pready === 1'b1 &&
                 apb.pslverr === 1'b0 && apb.pwrite === 1'b1 &&
                 apb.paddr[11:2] == PWR_OFF_WORD) begin
      pwr_off_now <= {apb.pstrb[1] ? apb.pwdata[15:8] : pwr_off_now[15:8],
                      apb.pstrb[0] ? apb.pwdata[7:0] : pwr_off_now[7:0]};
    end
    pwr_off_before <= pwr_off_now;

    // Rises seen and the smallest count above PWR_OFF at a rise, for the report
    if (started && ctl.rst_n === 1'b1) begin
      if (puf.pwr_req === 1'b1 && !puf_req_seen) begin
        puf_rises++;
        if (int'(puf_off_count) - int'(pwr_off_before) < puf_least_slack)
          puf_least_slack = int'(puf_off_count) - int'(pwr_off_before);
      end
      if (ro.pwr_req === 1'b1 && !ro_req_seen) begin
        ro_rises++;
        if (int'(ro_off_count) - int'(pwr_off_before) < ro_least_slack)
          ro_least_slack = int'(ro_off_count) - int'(pwr_off_before);
      end
    end
    puf_req_seen <= puf.pwr_req === 1'b1;
    ro_req_seen <= ro.pwr_req === 1'b1;
  end

  final
    $display("off-time: %0d PUF and %0d RO request rises, least count over PWR_OFF %0d and %0d cycles",
             puf_rises, ro_rises, puf_least_slack, ro_least_slack);

  a_puf_off_time :
  assert property (@(posedge clk) disable iff (!started)
    $rose(puf.pwr_req) |-> puf_off_count >= 32'(pwr_off_before))
  else
    $error("o_puf_pwr_req rose after %0d cycles with the request and the synchronized acknowledge low, PWR_OFF is %0d",
           $sampled(puf_off_count), $sampled(pwr_off_before));
  a_ro_off_time :
  assert property (@(posedge clk) disable iff (!started)
    $rose(ro.pwr_req) |-> ro_off_count >= 32'(pwr_off_before))
  else
    $error("o_ro_pwr_req rose after %0d cycles with the request and the synchronized acknowledge low, PWR_OFF is %0d",
           $sampled(ro_off_count), $sampled(pwr_off_before));

  // Entropy
  a_ent_reset :
  assert property (@(posedge clk) disable iff (!started) reset_late |-> !ent.req);
  a_ent_ack_with_request :
  assert property (@(posedge clk) disable iff (!started) ent.ack |-> ent.req);
  a_ent_request_kept :
  assert property (@(posedge clk) disable iff (!started)
    $fell(ent.req) |-> $past(ent.ack) || $past(!ctl.rst_n) || ctl.zeroize_window || ctl.alert_fatal);

  // Sideload
  a_sl_one_at_a_time :
  assert property (@(posedge clk) disable iff (!started) $onehot0(sl_ack));
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_sl_check
    a_sl_reset :
    assert property (@(posedge clk) disable iff (!started)
      reset_late |-> !sl_ack[p] && !sl_err[p] && sl_key[p] == '0);
    a_sl_key_only_with_ack :
    assert property (@(posedge clk) disable iff (!started) !sl_ack[p] |-> sl_key[p] == '0);
    a_sl_error_key_zero :
    assert property (@(posedge clk) disable iff (!started) sl_ack[p] && sl_err[p] |-> sl_key[p] == '0);
    a_sl_ack_one_cycle :
    assert property (@(posedge clk) disable iff (!started) sl_ack[p] |=> !sl_ack[p]);
    a_sl_ack_pending :
    assert property (@(posedge clk) disable iff (!started) sl_ack[p] |-> sl_req[p]);
  end

  // Interrupt and alerts
  a_irq_reset :
  assert property (@(posedge clk) disable iff (!started)
    reset_late |-> !ctl.irq && !ctl.alert_fatal && !ctl.alert_recov);
  a_no_fatal :
  assert property (@(posedge clk) disable iff (!started || fault.fatal_allowed) !ctl.alert_fatal);

endmodule
