// Reset from unknown state

`timescale 1ns / 1ps

module tb_igp_reset_x;
  import igp_pkg::*;

  localparam real CLK_HALF_NS = 6.25;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned RUN_CYCLES = 600;

  logic clk = 1'b0;
  always #(CLK_HALF_NS) clk = ~clk;

  logic rst_n;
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

  // Hold every input but the clock and reset at zero, so only the design's own state is unknown
  igp_top u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cg_test_en (1'b0),
      .i_psel       (1'b0),
      .i_penable    (1'b0),
      .i_pwrite     (1'b0),
      .i_paddr      ('0),
      .i_pwdata     ('0),
      .i_pstrb      ('0),
      .i_pprot      ('0),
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

  // Control outputs and their names
  localparam int unsigned NUM_CONTROLS = 17;
  localparam string CONTROL_NAMES[NUM_CONTROLS] = '{
      "o_pready",
      "o_pslverr",
      "o_htrans",
      "o_puf_pwr_req",
      "o_puf_cs",
      "o_ent_req",
      "o_sl_ack",
      "o_sl_err",
      "o_irq",
      "o_alert_fatal/o_alert_recov",
      "o_puf_we",
      "o_puf_wdata",
      "o_ro_pwr_req",
      "o_ro_run",
      "o_ro_cs",
      "o_ro_group",
      "o_ro_pair"
  };

  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic logic [NUM_PORTS-1:0] control_field(int unsigned index);
    case (index)
      0: return NUM_PORTS'(pready);
      1: return NUM_PORTS'(pslverr);
      2: return NUM_PORTS'(htrans);
      3: return NUM_PORTS'(puf_pwr_req);
      4: return NUM_PORTS'(puf_cs);
      5: return NUM_PORTS'(ent_req);
      6: return sl_ack;
      7: return sl_err;
      8: return NUM_PORTS'(irq);
      9: return NUM_PORTS'({alert_recov, alert_fatal});
      10: return NUM_PORTS'(puf_we);
      11: return NUM_PORTS'({^puf_wdata, |puf_wdata});
      12: return NUM_PORTS'(ro_pwr_req);
      13: return NUM_PORTS'(ro_run);
      14: return NUM_PORTS'(ro_cs);
      15: return NUM_PORTS'({^ro_group, |ro_group});
      default: return NUM_PORTS'({^ro_pair, |ro_pair});
    endcase
  endfunction

  // Fail on a control output bit that is unknown or floating. In reset, every one must
  // also be low, and every sideload key zero.
  task automatic check_controls(string phase, bit in_reset);
    for (int unsigned index = 0; index < NUM_CONTROLS; index++) begin
      logic [NUM_PORTS-1:0] value;
      value = control_field(index);
      checks++;
      if ($isunknown(value)) begin
        errors++;
        $error("%s: %s is %b", phase, CONTROL_NAMES[index], value);
      end else if (in_reset && value != '0) begin
        errors++;
        $error("%s: %s is %b, reset holds it low", phase, CONTROL_NAMES[index], value);
      end
    end
    if (in_reset) begin
      checks++;
      if (sl_key !== '0) begin
        errors++;
        $error("%s: a sideload key is not zero", phase);
      end
    end
  endtask

  int unsigned cycle = 0;

  initial begin
    // Start with reset low and every register unknown
    rst_n = 1'b0;
    $display("reset_x: checking the control outputs after each of %0d reset edges", RESET_CYCLES);
    for (int unsigned edge_count = 1; edge_count <= RESET_CYCLES; edge_count++) begin
      @(posedge clk);
      #1;
      check_controls($sformatf("reset edge %0d", edge_count), 1'b1);
    end

    // Release reset away from the clock edge and watch through the wipe. The units leave
    // reset one cycle after the port, so the first cycle still holds their reset values.
    @(negedge clk);
    rst_n = 1'b1;
    $display("reset_x: reset released, watching %0d cycles", RUN_CYCLES);
    for (cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      check_controls($sformatf("cycle %0d after reset", cycle + 1), cycle == 0);
    end

    if (errors == 0) begin
      $display("TEST PASSED: %0d checks", checks);
    end else begin
      $error("TEST FAILED: %0d of %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
