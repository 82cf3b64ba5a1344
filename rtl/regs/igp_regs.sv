// Register front end and command dispatcher

module igp_regs
  import igp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic [31:0] o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,

    // Configuration, interrupt and clock request
    output config_t o_cfg,
    output logic    o_irq,
    output logic    o_busy,

    // Zeroize and alerts
    output logic                 o_zeroize_req,
    input  logic                 i_zeroize_start,
    input  logic                 i_zeroize_active,
    input  logic                 i_fatal,
    input  logic [NUM_RECOV-1:0] i_recov_cause,
    input  logic [NUM_FATAL-1:0] i_fatal_cause,
    input  logic                 i_recov_new,
    output logic [NUM_RECOV-1:0] o_recov_clear,
    output logic                 o_dispatch_idle,
    output logic                 o_fault_posted,

    // Vault status
    input logic                               i_root_valid,
    input logic [NUM_SLOTS-1:0]               i_slot_valid,
    input logic [NUM_SLOTS-1:0]               i_slot_locked,
    input logic [NUM_SLOTS-1:0][POLICY_W-1:0] i_slot_policy,

    // Work RAM wipe, seeds and clears
    output logic o_wram_wipe,
    input  logic i_wipe_busy,
    output logic o_mask_seed,
    input  logic i_mask_seed_done,
    output logic o_ks_seed,
    input  logic i_ks_seed_done,
    output logic o_unit_clear,
    output logic o_ks_clear,

    // Response wipe once the KDF has the response
    output logic                   o_secret_clear,
    output logic                   o_range_wipe,
    output logic [WRAM_ADDR_W-1:0] o_range_first,
    output logic [WRAM_ADDR_W-1:0] o_range_last,
    input  logic                   i_range_done,

    // PUF sequencer
    output logic         o_puf_start,
    output logic         o_puf_store,
    input  logic         i_puf_done,
    input  unit_status_e i_puf_status,
    input  logic         i_puf_busy,

    // Enrollment engine
    output logic o_enroll_start,
    output logic o_enroll_majority,
    output logic o_enroll_first,
    input  logic i_enroll_done,
    input  logic i_enroll_busy,

    // Encoder
    output logic        o_enc_start,
    output encoder_op_e o_enc_op,
    input  logic        i_enc_done,
    input  logic        i_enc_busy,

    // Helper-data manager
    output logic         o_hlp_start,
    output helper_op_e   o_hlp_op,
    input  logic         i_hlp_done,
    input  unit_status_e i_hlp_status,
    input  code_e        i_hlp_tag_code,
    input  logic         i_hlp_busy,

    // Decoder pair
    output logic o_gmd_start,
    input  logic i_pass_done,
    input  logic i_level_done,
    input  logic i_gmd_done,
    input  logic i_gmd_fail,
    input  logic i_gmd_busy,
    input  logic i_rm_busy,

    // Decoder pair lockstep, keystream check and the window's deferral of both
    input  logic i_lockstep_err,
    input  logic i_keystream_err,
    output logic o_lockstep_defer,

    // Keccak unit
    output logic           o_kc_start,
    output keccak_mode_e   o_kc_mode,
    output keccak_client_e o_kc_client,
    input  logic           i_kc_done,
    input  logic           i_kc_busy,

    // Vault control
    output key_dest_e                o_key_dest,
    output logic                     o_root_clear,
    output logic                     o_root_promote,
    output logic                     o_derive_start,
    output logic      [  SLOT_W-1:0] o_derive_slot,
    output logic      [         3:0] o_derive_parent,
    output logic      [POLICY_W-1:0] o_derive_policy,
    output logic      [ LABEL_W-1:0] o_derive_label,
    input  status_e                  i_derive_check,
    input  logic                     i_derive_done,
    input  logic                     i_vault_fsm_busy,
    output logic                     o_root_stream,
    input  logic                     i_root_stream_done,

    // Public-key engine
    output logic                                   o_pka_start,
    output pka_step_e                              o_pka_step,
    output logic                                   o_pka_sign,
    output pka_hash_e                              o_pka_hash,
    input  logic                                   i_pka_done,
    input  unit_status_e                           i_pka_status,
    input  logic         [NUM_PKA_CHECKS-1:0][1:0] i_pka_codes,
    input  logic                                   i_pka_busy,
    input  logic         [         OUT_W-1:0]      i_pka_out,
    input  logic                                   i_measure_valid,
    input  logic         [        LANE_W-1:0]      i_measure_lane,
    output logic         [     MEASURE_W-1:0]      o_measure,

    // State checks
    output logic o_fsm_err,
    output logic o_fsm_mismatch
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_COUNT_W = 3;

  // Command queue
  logic cmd_push;
  command_t cmd_push_data;
  logic cmd_pop;
  logic cmd_flush;
  command_t cmd_head;
  logic cmd_empty;
  logic cmd_full;
  logic [QUEUE_COUNT_W-1:0] cmd_count;

  // Result queue
  logic res_push;
  result_t res_push_data;
  logic res_pop;
  result_t res_head;
  logic res_empty;
  logic res_full;
  logic [QUEUE_COUNT_W-1:0] res_count;

  // Dispatcher status
  logic running;
  logic active;
  logic locked;
  logic [2:0] discarded;
  logic zeroize_settling;

  // Hardware faults that the window check turns into ERR_FAULT: the decoder copies differ
  // or the keystream check failed
  logic window_err;

  // Measurement register, the MEASURE result waiting for its post, and ATTEST_OUT
  logic [MEASURE_W-1:0] measure_r;
  logic [MEASURE_W-1:0] measure_pending_r;
  logic [OUT_W-1:0] attest_out_r;
  logic attest_start;
  logic codes_good;
  logic attest_load;
  logic measure_load;

  assign window_err = i_lockstep_err || i_keystream_err;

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
      .o_prdata          (o_prdata),
      .o_pready          (o_pready),
      .o_pslverr         (o_pslverr),
      .o_cfg             (o_cfg),
      .o_irq             (o_irq),
      .o_cmd_push        (cmd_push),
      .o_cmd             (cmd_push_data),
      .i_cmd_full        (cmd_full),
      .i_cmd_count       (cmd_count),
      .o_res_pop         (res_pop),
      .i_res_head        (res_head),
      .i_res_empty       (res_empty),
      .i_res_count       (res_count),
      .i_res_push        (res_push),
      .i_running         (running),
      .i_locked          (locked),
      .i_discarded       (discarded),
      .o_zeroize_req     (o_zeroize_req),
      .i_zeroize_active  (i_zeroize_active),
      .o_zeroize_settling(zeroize_settling),
      .i_fatal           (i_fatal),
      .i_recov_cause     (i_recov_cause),
      .i_fatal_cause     (i_fatal_cause),
      .i_recov_new       (i_recov_new),
      .o_recov_clear     (o_recov_clear),
      .i_wipe_busy       (i_wipe_busy),
      .i_root_valid      (i_root_valid),
      .i_slot_valid      (i_slot_valid),
      .i_slot_locked     (i_slot_locked),
      .i_slot_policy     (i_slot_policy),
      .i_measure         (measure_r),
      .i_attest_out      (attest_out_r)
  );

  igp_cmd_queue #(
      .DEPTH(QUEUE_DEPTH),
      .QUEUE_COUNT_W(QUEUE_COUNT_W)
  ) u_cmd_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (cmd_push),
      .i_data (cmd_push_data),
      .i_pop  (cmd_pop),
      .i_flush(cmd_flush),
      .o_head (cmd_head),
      .o_empty(cmd_empty),
      .o_full (cmd_full),
      .o_count(cmd_count)
  );

  igp_result_queue #(
      .DEPTH(QUEUE_DEPTH),
      .QUEUE_COUNT_W(QUEUE_COUNT_W)
  ) u_result_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (res_push),
      .i_data (res_push_data),
      .i_pop  (res_pop),
      .o_head (res_head),
      .o_empty(res_empty),
      .o_full (res_full),
      .o_count(res_count)
  );

  igp_dispatch u_dispatch (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cmd_empty       (cmd_empty),
      .i_cmd_head        (cmd_head),
      .i_cmd_count       (cmd_count),
      .o_cmd_pop         (cmd_pop),
      .o_cmd_flush       (cmd_flush),
      .i_res_full        (res_full),
      .o_res_push        (res_push),
      .o_res_data        (res_push_data),
      .o_running         (running),
      .o_active          (active),
      .o_locked          (locked),
      .o_discarded       (discarded),
      .o_dispatch_idle   (o_dispatch_idle),
      .i_ro_source       (o_cfg.ro_source),
      .i_zeroize_start   (i_zeroize_start),
      .i_zeroize_active  (i_zeroize_active),
      .i_fatal           (i_fatal),
      .o_wram_wipe       (o_wram_wipe),
      .i_wipe_busy       (i_wipe_busy),
      .o_mask_seed       (o_mask_seed),
      .i_mask_seed_done  (i_mask_seed_done),
      .o_ks_seed         (o_ks_seed),
      .i_ks_seed_done    (i_ks_seed_done),
      .o_unit_clear      (o_unit_clear),
      .o_ks_clear        (o_ks_clear),
      .o_secret_clear    (o_secret_clear),
      .o_range_wipe      (o_range_wipe),
      .o_range_first     (o_range_first),
      .o_range_last      (o_range_last),
      .i_range_done      (i_range_done),
      .o_puf_start       (o_puf_start),
      .o_puf_store       (o_puf_store),
      .i_puf_done        (i_puf_done),
      .i_puf_status      (i_puf_status),
      .i_puf_busy        (i_puf_busy),
      .o_enroll_start    (o_enroll_start),
      .o_enroll_majority (o_enroll_majority),
      .o_enroll_first    (o_enroll_first),
      .i_enroll_done     (i_enroll_done),
      .i_enroll_busy     (i_enroll_busy),
      .o_enc_start       (o_enc_start),
      .o_enc_op          (o_enc_op),
      .i_enc_done        (i_enc_done),
      .i_enc_busy        (i_enc_busy),
      .o_hlp_start       (o_hlp_start),
      .o_hlp_op          (o_hlp_op),
      .i_hlp_done        (i_hlp_done),
      .i_hlp_status      (i_hlp_status),
      .i_hlp_tag_code    (i_hlp_tag_code),
      .i_hlp_busy        (i_hlp_busy),
      .o_gmd_start       (o_gmd_start),
      .i_pass_done       (i_pass_done),
      .i_level_done      (i_level_done),
      .i_gmd_done        (i_gmd_done),
      .i_gmd_fail        (i_gmd_fail),
      .i_gmd_busy        (i_gmd_busy),
      .i_rm_busy         (i_rm_busy),
      .i_window_err      (window_err),
      .o_lockstep_defer  (o_lockstep_defer),
      .o_kc_start        (o_kc_start),
      .o_kc_mode         (o_kc_mode),
      .o_kc_client       (o_kc_client),
      .i_kc_done         (i_kc_done),
      .i_kc_busy         (i_kc_busy),
      .o_key_dest        (o_key_dest),
      .o_root_clear      (o_root_clear),
      .o_root_promote    (o_root_promote),
      .o_derive_start    (o_derive_start),
      .o_derive_slot     (o_derive_slot),
      .o_derive_parent   (o_derive_parent),
      .o_derive_policy   (o_derive_policy),
      .o_derive_label    (o_derive_label),
      .i_derive_check    (i_derive_check),
      .i_derive_done     (i_derive_done),
      .i_vault_fsm_busy  (i_vault_fsm_busy),
      .i_root_valid      (i_root_valid),
      .o_root_stream     (o_root_stream),
      .i_root_stream_done(i_root_stream_done),
      .o_pka_start       (o_pka_start),
      .o_pka_step        (o_pka_step),
      .o_pka_sign        (o_pka_sign),
      .o_pka_hash        (o_pka_hash),
      .i_pka_done        (i_pka_done),
      .i_pka_status      (i_pka_status),
      .i_pka_codes       (i_pka_codes),
      .i_pka_busy        (i_pka_busy),
      .o_attest_start    (attest_start),
      .o_fsm_err         (o_fsm_err),
      .o_fsm_mismatch    (o_fsm_mismatch)
  );

  // Load ATTEST_OUT from the engine's output register only in the post of an attest
  // command that passed, with every code still good, and M only in the post of a MEASURE
  always_comb begin
    codes_good = 1'b1;
    for (int unsigned check = 0; check < NUM_PKA_CHECKS; check++) begin
      if (i_pka_codes[check] != CODE_GOOD) begin
        codes_good = 1'b0;
      end
    end
  end

  assign attest_load = res_push && (res_push_data.status == ST_OK) && codes_good &&
      (res_push_data.opcode inside {OP_ATTEST_KEY, OP_ATTEST_SIGN});
  assign measure_load = res_push && (res_push_data.status == ST_OK) &&
      (res_push_data.opcode == OP_MEASURE);

  // Clear ATTEST_OUT when an attest command starts and while a zeroize runs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      attest_out_r <= '0;
    end else if (i_zeroize_active || attest_start) begin
      attest_out_r <= '0;
    end else if (attest_load) begin
      attest_out_r <= i_pka_out;
    end
  end

  // Collect the MEASURE result lanes in lane order, lane 0 ending in bits 63:0. M itself
  // is kept over a zeroize and cleared by reset alone.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      measure_pending_r <= '0;
    end else if (i_zeroize_active || o_unit_clear) begin
      measure_pending_r <= '0;
    end else if (i_measure_valid) begin
      measure_pending_r <= {i_measure_lane, measure_pending_r[MEASURE_W-1:LANE_W]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      measure_r <= '0;
    end else if (measure_load) begin
      measure_r <= measure_pending_r;
    end
  end

  assign o_measure = measure_r;

  // Posted ERR_FAULT, a fatal event. It leaves here unregistered so that the fatal flag
  // blocks the next command from the cycle after the post.
  assign o_fault_posted = res_push && (res_push_data.status == ST_ERR_FAULT);

  // Clock request. The top level adds the APB select and the alert inputs as wake terms, and the
  // registered zeroize flag keeps the clock running for the edge that sees the zeroize end.
  assign o_busy = active || !cmd_empty || i_zeroize_active || zeroize_settling;

`ifndef SYNTHESIS
  // Antecedents that span an edge also check the reset, because a reset held low for one
  // edge only has risen again before the assertions run at that edge

  // Nothing waits for a clock edge while the clock may be stopped
  a_quiet_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_busy |-> !o_unit_clear && !o_wram_wipe && !res_push && !cmd_pop && !o_secret_clear &&
      !o_range_wipe && !o_ks_seed && !o_ks_clear && !o_pka_start && !o_root_stream);

  // A posted ERR_FAULT is fatal from the next cycle on
  a_fault_fatal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_fault_posted |=> i_fatal);

  // ATTEST_OUT changes only by its load, its clear at a start, a zeroize or reset
  a_attest_out_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && !attest_load && !attest_start && !i_zeroize_active |=> $stable(
      attest_out_r
  ));
  a_attest_out_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && attest_load && !i_zeroize_active && !attest_start |=> (attest_out_r == $past(
      i_pka_out
  )));

  // M changes only in the post of a MEASURE
  a_measure_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !measure_load |=> $stable(
      measure_r
  ));

  // The MEASURE lanes come only while a command runs
  a_measure_lanes_in_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_measure_valid |-> active);
`endif

endmodule
