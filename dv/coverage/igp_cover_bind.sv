// Cover point binds

bind igp_regs igp_cover_regs u_cover_regs (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_res_push(res_push),
    .i_result(res_push_data),
    .i_active(active),
    .i_cmd_empty(cmd_empty),
    .i_res_full(res_full),
    .i_push_refused_full(i_psel && i_penable && i_pwrite && o_pready && o_pslverr && cmd_full &&
                         ({i_paddr[11:2], 2'b00} == REG_CMD))
);

bind igp_dispatch igp_cover_dispatch u_cover_dispatch (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_zeroize_start(i_zeroize_start),
    .i_step({
      state_r[S_D_RUN],
      state_r[S_D_CHECK],
      state_r[S_R_CHECK],
      state_r[S_R_HMAC],
      state_r[S_R_KDF],
      state_r[S_R_GMD2],
      state_r[S_R_PASS2],
      state_r[S_R_GMD1],
      state_r[S_R_PASS1],
      state_r[S_R_FETCH],
      state_r[S_R_READ],
      state_r[S_R_SEED],
      state_r[S_R_DRAW],
      state_r[S_E_STORE],
      state_r[S_E_TAG],
      state_r[S_E_HMAC],
      state_r[S_E_DIGEST],
      state_r[S_E_HEADER],
      state_r[S_E_KDF],
      state_r[S_E_READ],
      state_r[S_E_SEED],
      state_r[S_E_DRAW],
      state_r[S_IDLE]
    }),
    .i_gmd_busy(i_gmd_busy),
    .i_cmd_active(cmd_active_r),
    .i_opcode(cmd_r.opcode),
    .i_ro_enroll_read_end(u_seq.state_r[S_E_READ] && u_seq.state_nxt[S_E_KDF] && i_ro_source &&
                          (u_seq.readout_r == '0))
);

bind igp_alert_pwr igp_cover_alert u_cover_alert (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_recov_event   (i_recov_event),
    .i_fsm_err       (|i_fsm_err),
    .i_fsm_mismatch  (|i_fsm_mismatch),
    .i_fault_posted  (i_fault_posted),
    .i_fault_cause   (fatal_cause_r[FATAL_FAULT]),
    .i_lockstep_cause(fatal_cause_r[FATAL_LOCKSTEP]),
    .i_keystream_cause(fatal_cause_r[FATAL_KEYSTREAM])
);

bind igp_puf_seq igp_cover_puf u_cover_puf (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_wait_rise  (u_sram_hs.fsm_r[u_sram_hs.H_WAIT_ACK]),
    .i_wait_fall  (u_sram_hs.fsm_r[u_sram_hs.H_WAIT_FALL]),
    .i_timed_out  (u_sram_hs.timed_out),
    .i_ack        (u_sram_hs.ack_sync),
    .i_done       (fsm_r[C_DONE]),
    .i_power_fail (power_fail),
    .i_bias_fail  ((ones_r < i_cfg.health_hw_min) || (ones_r > i_cfg.health_hw_max)),
    .i_stuck_fail (stuck_r > i_cfg.health_stuck),
    .i_clear      (i_clear),
    .i_req        (o_puf_pwr_req),
    .i_write      (o_puf_we),
    .i_dwell_start(u_sram.hold_load),
    .i_dwell_zero (i_cfg.age_dwell == '0),
    .i_release    (sram_release),
    .i_off_start  (u_sram_hs.off_step && (u_sram_hs.off_r == '0)),
    .i_rise_held  (u_sram_hs.fsm_r[u_sram_hs.H_WAIT_LOW] && !u_sram_hs.ack_sync && u_sram_hs.flushed &&
                   !u_sram_hs.off_done)
);

bind igp_puf_seq igp_cover_ro_seq u_cover_ro_seq (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_ro         (ro_r),
    .i_done       (fsm_r[C_DONE]),
    .i_power_fail (power_fail),
    .i_window_fail(ro_window_fail),
    .i_class0_fail(ro_class0_fail),
    .i_bias_fail  ((ones_r < i_cfg.health_hw_min) || (ones_r > i_cfg.health_hw_max)),
    .i_stuck_fail (stuck_r > i_cfg.health_stuck),
    .i_wait_rise  (u_ro_hs.fsm_r[u_ro_hs.H_WAIT_ACK]),
    .i_wait_fall  (u_ro_hs.fsm_r[u_ro_hs.H_WAIT_FALL]),
    .i_timed_out  (u_ro_hs.timed_out),
    .i_ack        (u_ro_hs.ack_sync)
);

bind igp_puf_ro igp_cover_ro u_cover_ro (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_class_write(class_write),
    .i_class      (bit_class),
    .i_tie_take   (ent_take),
    .i_ties       (ties_r),
    .i_tie_word   (i_ent_data),
    .i_count_valid(count_valid_r),
    .i_count      (count_r),
    .i_shift      (shift_r),
    .i_window_min (i_cfg.ro_window_min),
    .i_window_max (i_cfg.ro_window_max)
);

// The sequencer is also cleared after every result, so the zeroize flag is required too
bind igp_top igp_cover_ro_abort u_cover_ro_abort (
    .i_clk          (i_clk),
    .i_rst_n        (check_rst_n),
    .i_zeroize_clear(datapath_clear && zeroize_active),
    .i_gate         (u_puf_seq.u_ro.fsm_r[u_puf_seq.u_ro.R_RUN]),
    .i_stop         (u_puf_seq.u_ro.fsm_r[u_puf_seq.u_ro.R_STOP]),
    .i_reads        (u_puf_seq.u_ro.fsm_r[u_puf_seq.u_ro.R_READ] || u_puf_seq.u_ro.cs_r),
    .i_gap          (u_puf_seq.u_ro.fsm_r[u_puf_seq.u_ro.R_GAP] && !u_puf_seq.u_ro.cs_r),
    .i_enroll       (u_puf_seq.u_ro.enroll_r)
);

bind igp_helper igp_cover_source u_cover_source (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_header_check(fsm_r[H_FLUSH] && !wreq_r && (op_r == HLP_FETCH) && (status_r == UNIT_OK)),
    .i_ro_selected (i_cfg.ro_source),
    .i_sram_header (header_r == REC_HEADER),
    .i_ro_header   (header_r == REC_HEADER_RO)
);

bind igp_ahb_mgr igp_cover_ahb u_cover_ahb (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_write      (write_r),
    .i_error_first(error_first),
    .i_burst_end  (fsm_r[A_LAST] && i_hready && !draining),
    .i_retried    (retry_r != '0),
    .i_limit      (fsm_r[A_ERR] && i_hready && !draining && (retry_r >= i_retry_limit)),
    .i_clear      (i_clear),
    .i_in_burst   (fsm_r[A_ADDR] || fsm_r[A_LAST] || fsm_r[A_ERR])
);

bind igp_vault_sideload igp_cover_sideload u_cover_sideload (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_req       (i_sl_req),
    .i_ack       (grant_any),
    .i_port      (grant_port),
    .i_zeroize   (i_zeroize),
    .i_slot_valid(i_next_valid[grant_slot]),
    .i_exportable(grant_exportable),
    .i_bound_here(grant_bound_port == grant_port)
);

// The first passes and the failure come from the ports, the trial boundary from the
// RS decoder's degree and the erasure count
bind igp_gmd igp_cover_gmd #(
    .T     (T),
    .TRIALS(TRIALS)
) u_cover_gmd (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_start         (i_start),
    .i_level_done    (o_level_done),
    .i_done          (o_done),
    .i_fail          (o_fail),
    .i_trial_pass    (o_trial_pass),
    .i_trial_done    (state_q[ST_RUN] && dec_done),
    .i_trial_pass_now(dec_pass),
    .i_trial         (3'(trial_r)),
    .i_length        (8'(u_dec.len_r)),
    .i_erasures      (8'(erase_count_r))
);

bind igp_dec_pair igp_cover_pair u_cover_pair (
    .i_clk          (i_flag_clk),
    .i_rst_n        (i_rst_n),
    .i_index_error  (index_error_a || index_error_b),
    .i_held_by_reads((|cand_read_d_r) && !gmd_busy_a && !gmd_busy_b && !(|gmd_busy_d_r) &&
                     !sym_valid_a && !sym_valid_b && !(|start_d_r))
);

bind igp_dispatch_seq igp_cover_window u_cover_window (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_window_err   (i_window_err),
    .i_in_window    (in_window),
    .i_window_end   (window_end),
    .i_check_step   (state_r[S_R_CHECK]),
    .i_tag_code     (i_hlp_tag_code),
    .i_schedule_code(u_window.schedule_nxt),
    .i_fault_code   (u_window.fault_nxt)
);

bind igp_keystream igp_cover_mask u_cover_mask (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_clear    (i_clear),
    .i_drawing  (fsm_r[S_DRAW]),
    .i_warming  (fsm_r[S_WARM]),
    .i_seed_done(o_seed_done),
    .i_ent_req  (o_ent_req),
    .i_ent_ack  (i_ent_ack),
    .i_step     (i_step),
    .i_seeded   (o_seeded)
);

bind igp_dispatch_seq igp_cover_seed u_cover_seed (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_seed_state    ({state_r[S_D_KSEED], state_r[S_R_KSEED], state_r[S_E_KSEED]}),
    .i_zeroize       (i_zeroize_active),
    .i_fallback_clear(state_r[S_R_KDF] && rebuild_end && !i_done_now[D_ENC] && !secret_cleared_r)
);

// Keystream check faults by the command that meets them, bound at the top for the
// command's opcode and the window's deferral
bind igp_top igp_cover_keystream u_cover_keystream (
    .i_clk          (i_clk),
    .i_rst_n        (check_rst_n),
    .i_check_err    (keystream_err),
    .i_unseeded_busy(u_keystream.unseeded_busy),
    .i_zero_step    (u_keystream.zero_step),
    .i_opcode       (u_regs.u_dispatch.cmd_r.opcode),
    .i_in_window    (lockstep_defer)
);

// Decode outcomes by the pair's done and the posted result
bind igp_top igp_cover_decode u_cover_decode (
    .i_clk     (i_clk),
    .i_rst_n   (check_rst_n),
    .i_gmd_done(u_pair.o_gmd_done),
    .i_gmd_fail(u_pair.o_gmd_fail),
    .i_res_push(u_regs.res_push),
    .i_result  (u_regs.res_push_data)
);

bind igp_dispatch igp_cover_attest u_cover_attest (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_cmd_pop   (o_cmd_pop),
    .i_cmd_opcode(i_cmd_head.opcode),
    .i_res_push  (o_res_push),
    .i_result    (o_res_data)
);

// The engine's points are bound twice: into the engine for its unit test, and into
// the top level on the free-running clock, which still runs in the zeroize and reset
// cycles that the engine's gated clock may skip. Their counts fold into one.
bind igp_top igp_cover_pka u_cover_pka (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_start  (pka_start),
    .i_step   (pka_step),
    .i_clear  (unit_clear),
    .i_zeroize(zeroize_active),
    .i_done   (pka_done),
    .i_status (pka_status),
    .i_codes  (pka_codes),
    .i_ent_req(ent_req[EC_PKA]),
    .i_ent_ack(ent_ack[EC_PKA])
);

bind igp_pka igp_cover_pka u_cover_pka (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_start  (i_start),
    .i_step   (i_step),
    .i_clear  (i_clear),
    .i_zeroize(i_zeroize),
    .i_done   (o_done),
    .i_status (o_status),
    .i_codes  (o_codes),
    .i_ent_req(o_ent_req),
    .i_ent_ack(i_ent_ack)
);
