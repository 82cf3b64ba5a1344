// Dispatcher miter for mutant M129

module m129_miter
  import igp_pkg::*;
  import igp_dispatch_pkg::*;
(
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_cmd_empty,
    input command_t                       i_cmd_head,
    input logic [2:0]                     i_cmd_count,
    input logic                           i_res_full,
    input logic                           i_ro_source,
    input logic                           i_zeroize_start,
    input logic                           i_zeroize_active,
    input logic                           i_fatal,
    input logic                           i_wipe_busy,
    input logic                           i_mask_seed_done,
    input logic                           i_ks_seed_done,
    input logic                           i_range_done,
    input logic                           i_puf_done,
    input unit_status_e                   i_puf_status,
    input logic                           i_puf_busy,
    input logic                           i_enroll_done,
    input logic                           i_enroll_busy,
    input logic                           i_enc_done,
    input logic                           i_enc_busy,
    input logic                           i_hlp_done,
    input unit_status_e                   i_hlp_status,
    input code_e                          i_hlp_tag_code,
    input logic                           i_hlp_busy,
    input logic                           i_pass_done,
    input logic                           i_level_done,
    input logic                           i_gmd_done,
    input logic                           i_gmd_fail,
    input logic                           i_gmd_busy,
    input logic                           i_rm_busy,
    input logic                           i_window_err,
    input logic                           i_kc_done,
    input logic                           i_kc_busy,
    input status_e                        i_derive_check,
    input logic                           i_derive_done,
    input logic                           i_vault_fsm_busy,
    input logic                           i_root_valid,
    input logic                           i_root_stream_done,
    input logic                           i_pka_done,
    input unit_status_e                   i_pka_status,
    input logic [NUM_PKA_CHECKS-1:0][1:0] i_pka_codes,
    input logic                           i_pka_busy
);

  // Outputs of one copy
  typedef struct packed {
    logic cmd_pop;
    logic cmd_flush;
    logic res_push;
    result_t res_data;
    logic running;
    logic active;
    logic locked;
    logic [2:0] discarded;
    logic dispatch_idle;
    logic wram_wipe;
    logic mask_seed;
    logic ks_seed;
    logic unit_clear;
    logic ks_clear;
    logic secret_clear;
    logic range_wipe;
    logic [WRAM_ADDR_W-1:0] range_first;
    logic [WRAM_ADDR_W-1:0] range_last;
    logic puf_start;
    logic puf_store;
    logic enroll_start;
    logic enroll_majority;
    logic enroll_first;
    logic enc_start;
    encoder_op_e enc_op;
    logic hlp_start;
    helper_op_e hlp_op;
    logic gmd_start;
    logic lockstep_defer;
    logic kc_start;
    keccak_mode_e kc_mode;
    keccak_client_e kc_client;
    key_dest_e key_dest;
    logic root_clear;
    logic root_promote;
    logic derive_start;
    logic [ SLOT_W-1:0] derive_slot;
    logic [ 3:0] derive_parent;
    logic [POLICY_W-1:0] derive_policy;
    logic [ LABEL_W-1:0] derive_label;
    logic root_stream;
    logic pka_start;
    pka_step_e pka_step;
    logic pka_sign;
    pka_hash_e pka_hash;
    logic attest_start;
    logic fsm_err;
    logic fsm_mismatch;
  } outputs_t;

  outputs_t out_design;
  outputs_t out_mutant;

  // Both copies take every input by name
  igp_dispatch u_design (
      .*,
      .o_cmd_pop        (out_design.cmd_pop),
      .o_cmd_flush      (out_design.cmd_flush),
      .o_res_push       (out_design.res_push),
      .o_res_data       (out_design.res_data),
      .o_running        (out_design.running),
      .o_active         (out_design.active),
      .o_locked         (out_design.locked),
      .o_discarded      (out_design.discarded),
      .o_dispatch_idle  (out_design.dispatch_idle),
      .o_wram_wipe      (out_design.wram_wipe),
      .o_mask_seed      (out_design.mask_seed),
      .o_ks_seed        (out_design.ks_seed),
      .o_unit_clear     (out_design.unit_clear),
      .o_ks_clear       (out_design.ks_clear),
      .o_secret_clear   (out_design.secret_clear),
      .o_range_wipe     (out_design.range_wipe),
      .o_range_first    (out_design.range_first),
      .o_range_last     (out_design.range_last),
      .o_puf_start      (out_design.puf_start),
      .o_puf_store      (out_design.puf_store),
      .o_enroll_start   (out_design.enroll_start),
      .o_enroll_majority(out_design.enroll_majority),
      .o_enroll_first   (out_design.enroll_first),
      .o_enc_start      (out_design.enc_start),
      .o_enc_op         (out_design.enc_op),
      .o_hlp_start      (out_design.hlp_start),
      .o_hlp_op         (out_design.hlp_op),
      .o_gmd_start      (out_design.gmd_start),
      .o_lockstep_defer (out_design.lockstep_defer),
      .o_kc_start       (out_design.kc_start),
      .o_kc_mode        (out_design.kc_mode),
      .o_kc_client      (out_design.kc_client),
      .o_key_dest       (out_design.key_dest),
      .o_root_clear     (out_design.root_clear),
      .o_root_promote   (out_design.root_promote),
      .o_derive_start   (out_design.derive_start),
      .o_derive_slot    (out_design.derive_slot),
      .o_derive_parent  (out_design.derive_parent),
      .o_derive_policy  (out_design.derive_policy),
      .o_derive_label   (out_design.derive_label),
      .o_root_stream    (out_design.root_stream),
      .o_pka_start      (out_design.pka_start),
      .o_pka_step       (out_design.pka_step),
      .o_pka_sign       (out_design.pka_sign),
      .o_pka_hash       (out_design.pka_hash),
      .o_attest_start   (out_design.attest_start),
      .o_fsm_err        (out_design.fsm_err),
      .o_fsm_mismatch   (out_design.fsm_mismatch)
  );

  igp_dispatch_mutant u_mutant (
      .*,
      .o_cmd_pop        (out_mutant.cmd_pop),
      .o_cmd_flush      (out_mutant.cmd_flush),
      .o_res_push       (out_mutant.res_push),
      .o_res_data       (out_mutant.res_data),
      .o_running        (out_mutant.running),
      .o_active         (out_mutant.active),
      .o_locked         (out_mutant.locked),
      .o_discarded      (out_mutant.discarded),
      .o_dispatch_idle  (out_mutant.dispatch_idle),
      .o_wram_wipe      (out_mutant.wram_wipe),
      .o_mask_seed      (out_mutant.mask_seed),
      .o_ks_seed        (out_mutant.ks_seed),
      .o_unit_clear     (out_mutant.unit_clear),
      .o_ks_clear       (out_mutant.ks_clear),
      .o_secret_clear   (out_mutant.secret_clear),
      .o_range_wipe     (out_mutant.range_wipe),
      .o_range_first    (out_mutant.range_first),
      .o_range_last     (out_mutant.range_last),
      .o_puf_start      (out_mutant.puf_start),
      .o_puf_store      (out_mutant.puf_store),
      .o_enroll_start   (out_mutant.enroll_start),
      .o_enroll_majority(out_mutant.enroll_majority),
      .o_enroll_first   (out_mutant.enroll_first),
      .o_enc_start      (out_mutant.enc_start),
      .o_enc_op         (out_mutant.enc_op),
      .o_hlp_start      (out_mutant.hlp_start),
      .o_hlp_op         (out_mutant.hlp_op),
      .o_gmd_start      (out_mutant.gmd_start),
      .o_lockstep_defer (out_mutant.lockstep_defer),
      .o_kc_start       (out_mutant.kc_start),
      .o_kc_mode        (out_mutant.kc_mode),
      .o_kc_client      (out_mutant.kc_client),
      .o_key_dest       (out_mutant.key_dest),
      .o_root_clear     (out_mutant.root_clear),
      .o_root_promote   (out_mutant.root_promote),
      .o_derive_start   (out_mutant.derive_start),
      .o_derive_slot    (out_mutant.derive_slot),
      .o_derive_parent  (out_mutant.derive_parent),
      .o_derive_policy  (out_mutant.derive_policy),
      .o_derive_label   (out_mutant.derive_label),
      .o_root_stream    (out_mutant.root_stream),
      .o_pka_start      (out_mutant.pka_start),
      .o_pka_step       (out_mutant.pka_step),
      .o_pka_sign       (out_mutant.pka_sign),
      .o_pka_hash       (out_mutant.pka_hash),
      .o_attest_start   (out_mutant.attest_start),
      .o_fsm_err        (out_mutant.fsm_err),
      .o_fsm_mismatch   (out_mutant.fsm_mismatch)
  );

  // Reset in the first cycle, free afterwards
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;

  // The block's context. The row drops the Keccak unit's and copy A's RM decoder's busy
  // flags unless both are high, and the dispatcher reads its busy flags only in idle
  // and in the drain after a zeroize clear. Neither unit is busy there: each runs only
  // inside a command's steps, the dispatcher leaves a step only with the unit's done,
  // and the zeroize clear stops both before the drain. The top level asserts this in
  // every simulation (a_kc_rm_idle_in_wait).
  always_comb begin
    if (!init_r && (u_design.state_r[S_IDLE] || u_design.state_r[S_Z_DRAIN])) begin
      assume (!i_rm_busy && !i_kc_busy);
    end
  end

  // Both copies give the same outputs in every cycle after the first reset
  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (!init_r) assert (out_design == out_mutant);
  end

  // Hold every register equal for the induction. The row changes no register's next
  // value under the context above, only the busy flags read in idle and in the drain.
  always_comb begin
    if (!init_r) begin
      assert (u_design.u_attest.range_wipe_r == u_mutant.u_attest.range_wipe_r);
      assert (u_design.u_attest.pka_hash_r == u_mutant.u_attest.pka_hash_r);
      assert (u_design.u_attest.pka_step_r == u_mutant.u_attest.pka_step_r);
      assert (u_design.u_attest.pka_start_r == u_mutant.u_attest.pka_start_r);
      assert (u_design.u_attest.root_stream_r == u_mutant.u_attest.root_stream_r);
      assert (u_design.u_attest.kc_client_r == u_mutant.u_attest.kc_client_r);
      assert (u_design.u_attest.kc_mode_r == u_mutant.u_attest.kc_mode_r);
      assert (u_design.u_attest.kc_start_r == u_mutant.u_attest.kc_start_r);
      assert (u_design.u_attest.ks_clear_r == u_mutant.u_attest.ks_clear_r);
      assert (u_design.u_attest.ks_seed_r == u_mutant.u_attest.ks_seed_r);
      assert (u_design.u_seq.secret_cleared_r == u_mutant.u_seq.secret_cleared_r);
      assert (u_design.u_seq.range_last_r == u_mutant.u_seq.range_last_r);
      assert (u_design.u_seq.range_wipe_r == u_mutant.u_seq.range_wipe_r);
      assert (u_design.u_seq.secret_clear_r == u_mutant.u_seq.secret_clear_r);
      assert (u_design.u_seq.derive_start_r == u_mutant.u_seq.derive_start_r);
      assert (u_design.u_seq.root_promote_r == u_mutant.u_seq.root_promote_r);
      assert (u_design.u_seq.root_clear_r == u_mutant.u_seq.root_clear_r);
      assert (u_design.u_seq.ks_seed_r == u_mutant.u_seq.ks_seed_r);
      assert (u_design.u_seq.mask_seed_r == u_mutant.u_seq.mask_seed_r);
      assert (u_design.u_seq.key_dest_r == u_mutant.u_seq.key_dest_r);
      assert (u_design.u_seq.kc_client_r == u_mutant.u_seq.kc_client_r);
      assert (u_design.u_seq.kc_mode_r == u_mutant.u_seq.kc_mode_r);
      assert (u_design.u_seq.kc_start_r == u_mutant.u_seq.kc_start_r);
      assert (u_design.u_seq.gmd_start_r == u_mutant.u_seq.gmd_start_r);
      assert (u_design.u_seq.hlp_op_r == u_mutant.u_seq.hlp_op_r);
      assert (u_design.u_seq.hlp_start_r == u_mutant.u_seq.hlp_start_r);
      assert (u_design.u_seq.enc_op_r == u_mutant.u_seq.enc_op_r);
      assert (u_design.u_seq.enc_start_r == u_mutant.u_seq.enc_start_r);
      assert (u_design.u_seq.enroll_first_r == u_mutant.u_seq.enroll_first_r);
      assert (u_design.u_seq.enroll_majority_r == u_mutant.u_seq.enroll_majority_r);
      assert (u_design.u_seq.enroll_start_r == u_mutant.u_seq.enroll_start_r);
      assert (u_design.u_seq.puf_store_r == u_mutant.u_seq.puf_store_r);
      assert (u_design.u_seq.puf_start_r == u_mutant.u_seq.puf_start_r);
      assert (u_design.u_seq.gmd_fail_r == u_mutant.u_seq.gmd_fail_r);
      assert (u_design.u_seq.readout_r == u_mutant.u_seq.readout_r);
      assert (u_design.u_seq.u_window.u_fault_code.state_r == u_mutant.u_seq.u_window.u_fault_code.state_r);
      assert (u_design.u_seq.u_window.u_schedule_code.state_r == u_mutant.u_seq.u_window.u_schedule_code.state_r);
      assert (u_design.u_seq.u_window.u_count.state_r == u_mutant.u_seq.u_window.u_count.state_r);
      assert (u_design.wram_wipe_r == u_mutant.wram_wipe_r);
      assert (u_design.unit_clear_r == u_mutant.unit_clear_r);
      assert (u_design.wipe_seen_r == u_mutant.wipe_seen_r);
      assert (u_design.done_seen_r == u_mutant.done_seen_r);
      assert (u_design.discarded_r == u_mutant.discarded_r);
      assert (u_design.locked_r == u_mutant.locked_r);
      assert (u_design.status_r == u_mutant.status_r);
      assert (u_design.cmd_active_r == u_mutant.cmd_active_r);
      assert (u_design.cmd_r == u_mutant.cmd_r);
      assert (u_design.u_step.state_r == u_mutant.u_step.state_r);
      assert (u_design.u_state_copy.state_r == u_mutant.u_state_copy.state_r);
      assert (u_design.u_state.state_r == u_mutant.u_state.state_r);
    end
  end

endmodule
