// APB read data and refusal proof

module apb_prdata_harness
  import igp_pkg::*;
(
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic                               i_psel,
    input logic                               i_penable,
    input logic                               i_pwrite,
    input logic [                       11:0] i_paddr,
    input logic [                       31:0] i_pwdata,
    input logic [                        3:0] i_pstrb,
    input logic [                        2:0] i_pprot,
    input logic                               i_cmd_full,
    input logic [                        2:0] i_cmd_count,
    input result_t                            i_res_head,
    input logic                               i_res_empty,
    input logic [                        2:0] i_res_count,
    input logic                               i_res_push,
    input logic                               i_running,
    input logic                               i_locked,
    input logic [                        2:0] i_discarded,
    input logic                               i_zeroize_active,
    input logic                               i_fatal,
    input logic [              NUM_RECOV-1:0] i_recov_cause,
    input logic [              NUM_FATAL-1:0] i_fatal_cause,
    input logic                               i_recov_new,
    input logic                               i_wipe_busy,
    input logic                               i_root_valid,
    input logic [              NUM_SLOTS-1:0] i_slot_valid,
    input logic [              NUM_SLOTS-1:0] i_slot_locked,
    input logic [NUM_SLOTS-1:0][POLICY_W-1:0] i_slot_policy
);

  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  config_t cfg;
  logic cmd_push;
  logic res_pop;
  logic zeroize_req;
  logic [NUM_RECOV-1:0] recov_clear;

  igp_apb_regs u_apb_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_psel            (i_psel),
      .i_penable         (i_penable),
      .i_pwrite          (i_pwrite),
      .i_paddr           (i_paddr),
      .i_pwdata          (i_pwdata),
      .i_pstrb           (i_pstrb),
      .i_pprot           (i_pprot),
      .o_prdata          (prdata),
      .o_pready          (pready),
      .o_pslverr         (pslverr),
      .o_cfg             (cfg),
      .o_irq             (),
      .o_cmd_push        (cmd_push),
      .o_cmd             (),
      .i_cmd_full        (i_cmd_full),
      .i_cmd_count       (i_cmd_count),
      .o_res_pop         (res_pop),
      .i_res_head        (i_res_head),
      .i_res_empty       (i_res_empty),
      .i_res_count       (i_res_count),
      .i_res_push        (i_res_push),
      .i_running         (i_running),
      .i_locked          (i_locked),
      .i_discarded       (i_discarded),
      .o_zeroize_req     (zeroize_req),
      .i_zeroize_active  (i_zeroize_active),
      .o_zeroize_settling(),
      .i_fatal           (i_fatal),
      .i_recov_cause     (i_recov_cause),
      .i_fatal_cause     (i_fatal_cause),
      .i_recov_new       (i_recov_new),
      .o_recov_clear     (recov_clear),
      .i_wipe_busy       (i_wipe_busy),
      .i_root_valid      (i_root_valid),
      .i_slot_valid      (i_slot_valid),
      .i_slot_locked     (i_slot_locked),
      .i_slot_policy     (i_slot_policy)
  );

  // Reset in the first cycle, free afterwards
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;

  logic checking;
  assign checking = !init_r && i_rst_n;

  // APB manager: an access phase follows the setup phase, and the transfer holds until ready
  logic access_r;
  logic setup_r;
  logic ready_r;
  logic [11:0] paddr_r;
  logic pwrite_r;
  logic [31:0] pwdata_r;
  logic [3:0] pstrb_r;
  logic [2:0] pprot_r;

  always_ff @(posedge i_clk) begin
    setup_r  <= i_psel && !i_penable;
    access_r <= i_psel && i_penable;
    ready_r  <= pready;
    paddr_r  <= i_paddr;
    pwrite_r <= i_pwrite;
    pwdata_r <= i_pwdata;
    pstrb_r  <= i_pstrb;
    pprot_r  <= i_pprot;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (!i_rst_n) assume (!i_psel);
    if (!init_r && i_rst_n && setup_r) assume (i_psel && i_penable);
    if (!init_r && i_rst_n && (setup_r || (access_r && !ready_r))) begin
      assume ((i_paddr == paddr_r) && (i_pwrite == pwrite_r) && (i_pwdata == pwdata_r) &&
              (i_pstrb == pstrb_r) && (i_pprot == pprot_r));
    end
    if (i_penable) assume (i_psel);
    if (!init_r && i_penable && !access_r) assume (setup_r);
    if (!init_r && access_r && ready_r) assume (!i_penable);
  end

  // Read data only in the ready cycle of an accepted read
  a_prdata_quiet :
  assert property (@(posedge i_clk) !checking || (prdata == '0) ||
      (pready && !pslverr && !i_pwrite));

  // A refused access has no effect
  a_refused_quiet :
  assert property (@(posedge i_clk) !checking || !pslverr ||
      (!cmd_push && !res_pop && !zeroize_req && (recov_clear == '0)));

  // A push is refused while the queue is full, during a zeroize and after a fatal alert
  a_push_refused :
  assert property (@(posedge i_clk) !checking || !(pready && i_pwrite && (i_paddr == REG_CMD) &&
      (i_cmd_full || i_zeroize_active || i_fatal)) || (pslverr && !cmd_push));

  // Configuration and label keep their values across a refused write
  config_t cfg_r;
  logic [LABEL_W-1:0] label_r;
  logic refused_r;

  always_ff @(posedge i_clk) begin
    cfg_r <= cfg;
    label_r <= u_apb_regs.label_r;
    refused_r <= checking && pslverr;
  end

  a_refused_kept :
  assert property (@(posedge i_clk) !checking || !refused_r ||
      ((cfg == cfg_r) && (u_apb_regs.label_r == label_r)));

  // A write that would leave the gate outside its range is refused, and the gate never leaves it
  logic [RO_GATE_W-1:0] gate_written;
  assign gate_written = i_pstrb[1] ? i_pwdata[8+:RO_GATE_W] : cfg.ro_gate;

  a_gate_refused :
  assert property (@(posedge i_clk) !checking || !(pready && i_pwrite && i_pprot[0] &&
      ({i_paddr[11:2], 2'b00} == REG_RO_CTRL) && ((gate_written < RO_GATE_W'(RO_GATE_MIN)) ||
      (gate_written > RO_GATE_W'(RO_GATE_MAX)))) || pslverr);

  a_gate_range :
  assert property (@(posedge i_clk) !checking ||
      ((cfg.ro_gate >= RO_GATE_W'(RO_GATE_MIN)) && (cfg.ro_gate <= RO_GATE_W'(RO_GATE_MAX))));

  always_ff @(posedge i_clk) begin
    if (checking) begin
      c_read : cover (pready && !pslverr && !i_pwrite && (prdata != '0));
      c_gate_refused : cover (pslverr && i_pwrite && ({i_paddr[11:2], 2'b00} == REG_RO_CTRL) &&
                              !i_running);
      c_gate_written : cover (pready && !pslverr && i_pwrite && i_pstrb[1] &&
                              ({i_paddr[11:2], 2'b00} == REG_RO_CTRL) &&
                              (i_pwdata[8+:RO_GATE_W] == RO_GATE_W'(RO_GATE_MIN)));
      c_refused_push : cover (pslverr && i_pwrite && (i_paddr == REG_CMD) && i_cmd_full);
    end
  end

endmodule
