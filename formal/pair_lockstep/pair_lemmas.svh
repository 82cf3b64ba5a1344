// Decoder pair lockstep lemmas

// Name the pair with LEMMA_PAIR and choose assert or assume with LEMMA_CHECK before
// this file is included. The includer provides i_clk, i_rst_n, reset_seen_r, phase_r,
// settled and transfers_r.

// Keep one register of copy A for two cycles and compare copy B with it. Both copies
// hold the same values until copy B takes its first delayed input, and copy B holds the
// values of copy A two cycles back from the fourth cycle after a clear or reset on.
// Copy A holds the reset value of the register, which is zero for every register but
// the one-hot states, in the first cycle after a clear or reset, and until its first
// input unless the register follows a combinational function of the others (HOLDS = 0).
`define PAIR_LEMMA(NAME, WIDTH, UNIT, PATH, RESET = 0, HOLDS = 1) \
  logic [WIDTH-1:0] NAME``_back1_r; \
  logic [WIDTH-1:0] NAME``_back2_r; \
  always_ff @(posedge i_clk) begin \
    NAME``_back1_r <= `LEMMA_PAIR.UNIT``_a.PATH; \
    NAME``_back2_r <= NAME``_back1_r; \
  end \
  a_``NAME : `LEMMA_CHECK property (@(posedge i_clk) !reset_seen_r || !i_rst_n || \
      (`LEMMA_PAIR.UNIT``_b.PATH == (settled ? NAME``_back2_r : `LEMMA_PAIR.UNIT``_a.PATH))); \
  a_``NAME``_clear : `LEMMA_CHECK property (@(posedge i_clk) !reset_seen_r || !i_rst_n || \
      (HOLDS ? settled : (phase_r != 3'd0)) || (`LEMMA_PAIR.UNIT``_a.PATH == (WIDTH)'(RESET)));

// Compare both stages of one delay line with the value it took one and two cycles back,
// or with its clear value in the cycles after a clear or reset
`define PIPE_LEMMA(NAME, WIDTH, PIPE, SOURCE, CLEAR) \
  logic [WIDTH-1:0] NAME``_back1_r; \
  logic [WIDTH-1:0] NAME``_back2_r; \
  always_ff @(posedge i_clk) begin \
    NAME``_back1_r <= SOURCE; \
    NAME``_back2_r <= NAME``_back1_r; \
  end \
  a_``NAME``_first : `LEMMA_CHECK property (@(posedge i_clk) !reset_seen_r || !i_rst_n || \
      (`LEMMA_PAIR.PIPE[0] == ((phase_r == 3'd0) ? (WIDTH)'(CLEAR) : NAME``_back1_r))); \
  a_``NAME``_last : `LEMMA_CHECK property (@(posedge i_clk) !reset_seen_r || !i_rst_n || \
      (`LEMMA_PAIR.PIPE[1] == ((phase_r <= 3'd1) ? (WIDTH)'(CLEAR) : NAME``_back2_r)));

  // The index checks follow the count of transfers
  a_count_a :
  `LEMMA_CHECK property (@(posedge i_clk)
      !reset_seen_r || (`LEMMA_PAIR.u_check_a.count_r == transfers_r));

  a_index_a :
  `LEMMA_CHECK property (@(posedge i_clk) !reset_seen_r || !`LEMMA_PAIR.u_check_a.error_r);

  // The delay lines carry the inputs and copy A outputs of the last two cycles
  `PIPE_LEMMA(feed_valid, 1, feed_valid_d_r, `LEMMA_PAIR.i_feed_valid, 0)
  `PIPE_LEMMA(feed_y, POINTS, feed_y_d_r, `LEMMA_PAIR.i_feed_y, 0)
  `PIPE_LEMMA(feed_cls, CLASS_W * POINTS, feed_cls_d_r, `LEMMA_PAIR.i_feed_cls, 0)
  `PIPE_LEMMA(feed_index, FEED_INDEX_BITS, feed_index_d_r, `LEMMA_PAIR.i_feed_index, 0)
  `PIPE_LEMMA(start, 1, start_d_r, `LEMMA_PAIR.i_gmd_start, 0)
  `PIPE_LEMMA(cand_index, INDEX_W, cand_index_d_r, `LEMMA_PAIR.i_cand_index, 0)
  `PIPE_LEMMA(cand_read, 1, cand_read_d_r, `LEMMA_PAIR.i_cand_read, 0)
  `PIPE_LEMMA(rm_out, RM_OUT_W, rm_out_d_r, `LEMMA_PAIR.rm_out_a, RM_OUT_CLEAR)
  `PIPE_LEMMA(gmd_out, GMD_OUT_W, gmd_out_d_r, `LEMMA_PAIR.gmd_out_a, 0)
  `PIPE_LEMMA(rm_busy, 1, rm_busy_d_r, `LEMMA_PAIR.rm_busy_a, 0)
  `PIPE_LEMMA(gmd_busy, 1, gmd_busy_d_r, (`LEMMA_PAIR.gmd_busy_a || `LEMMA_PAIR.gmd_done_a), 0)

  // The compare sees equal values in every cycle
  a_rm_compare :
  `LEMMA_CHECK property (@(posedge i_clk)
      !reset_seen_r || !i_rst_n || (`LEMMA_PAIR.rm_out_b == `LEMMA_PAIR.rm_out_d_r[1]));

  a_gmd_compare :
  `LEMMA_CHECK property (@(posedge i_clk)
      !reset_seen_r || !i_rst_n || (`LEMMA_PAIR.gmd_out_b == `LEMMA_PAIR.gmd_out_d_r[1]));

  // Copy A stays idle until its first input after a clear or reset
  a_rm_quiet :
  `LEMMA_CHECK property (@(posedge i_clk)
      !reset_seen_r || !i_rst_n || settled || (`LEMMA_PAIR.rm_out_a == RM_OUT_CLEAR));

  a_gmd_quiet :
  `LEMMA_CHECK property (@(posedge i_clk)
      !reset_seen_r || !i_rst_n || settled || (`LEMMA_PAIR.gmd_out_a == '0));

  // An idle RS decoder evaluates to zero, so the root flag and its delay rise in the
  // second and third cycles after a clear or reset
  a_idle_root :
  `LEMMA_CHECK property (@(posedge i_clk) !reset_seen_r || !i_rst_n || settled ||
      (`LEMMA_PAIR.u_gmd_a.u_dec.u_forney.root_r == (phase_r >= 3'd1)));

  a_idle_root_delay :
  `LEMMA_CHECK property (@(posedge i_clk) !reset_seen_r || !i_rst_n || settled ||
      (`LEMMA_PAIR.u_gmd_a.u_dec.u_forney.root_delay_r == (phase_r >= 3'd2)));

  // The level register and the pass pulse of copy B hold those of copy A two cycles back,
  // and copy A's level register is its RM decoder's level
`define OWN_LEMMA(NAME) \
  logic NAME``_back1_r; \
  logic NAME``_back2_r; \
  always_ff @(posedge i_clk) begin \
    NAME``_back1_r <= `LEMMA_PAIR.NAME``_a_r; \
    NAME``_back2_r <= NAME``_back1_r; \
  end \
  a_``NAME : `LEMMA_CHECK property (@(posedge i_clk) !reset_seen_r || !i_rst_n || \
      (`LEMMA_PAIR.NAME``_b_r == (settled ? NAME``_back2_r : `LEMMA_PAIR.NAME``_a_r))); \
  a_``NAME``_clear : `LEMMA_CHECK property (@(posedge i_clk) !reset_seen_r || !i_rst_n || \
      settled || !`LEMMA_PAIR.NAME``_a_r);

  `OWN_LEMMA(level)
  `OWN_LEMMA(pass)

  a_level_a :
  `LEMMA_CHECK property (@(posedge i_clk) !reset_seen_r || !i_rst_n ||
      (`LEMMA_PAIR.level_a_r == `LEMMA_PAIR.u_rm_a.level_r));

  // Copy B holds the state of copy A two cycles back
  `PAIR_LEMMA(check_count, FEED_INDEX_BITS, u_check, count_r)
  `PAIR_LEMMA(check_error, 1, u_check, error_r)

  `PAIR_LEMMA(rm_state, 6, u_rm, u_state_flop.state_r, 1)
  `PAIR_LEMMA(rm_row, 1, u_rm, row_r)
  `PAIR_LEMMA(rm_stage, 2, u_rm, stage_r)
  `PAIR_LEMMA(rm_wait, 2, u_rm, wait_r)
  `PAIR_LEMMA(rm_feed_y, POINTS, u_rm, feed_y_r)
  `PAIR_LEMMA(rm_feed_cls, CLASS_W * POINTS, u_rm, feed_cls_r)
  `PAIR_LEMMA(rm_feed_read, 1, u_rm, feed_read_r)
  `PAIR_LEMMA(rm_ping_read, 1, u_rm, ping_read_r)
  `PAIR_LEMMA(rm_pong_read, 1, u_rm, pong_read_r)
  `PAIR_LEMMA(rm_ping_write, 1, u_rm, ping_write_r)
  `PAIR_LEMMA(rm_pong_write, 1, u_rm, pong_write_r)
  `PAIR_LEMMA(rm_level, 1, u_rm, level_r)
  `PAIR_LEMMA(rm_feed_sym, M, u_rm, feed_sym_r)
  `PAIR_LEMMA(rm_partial, PARTIAL_W, u_rm, partial_r)
  `PAIR_LEMMA(rm_acc, VALUE_W, u_rm, acc_r)
  `PAIR_LEMMA(rm_corr_bit, 1, u_rm, corr_bit_r)
  `PAIR_LEMMA(rm_corr_mag, MARGIN_BITS, u_rm, corr_mag_r)
  `PAIR_LEMMA(rm_part_valid, 1, u_rm, part_valid_r)
  `PAIR_LEMMA(rm_part_first, 1, u_rm, part_first_r)
  `PAIR_LEMMA(rm_part_last, 1, u_rm, part_last_r)
  `PAIR_LEMMA(rm_acc_done, 1, u_rm, acc_done_r)
  `PAIR_LEMMA(rm_corr_valid, 1, u_rm, corr_valid_r)
  `PAIR_LEMMA(top_low, 8 * VALUE_W, u_rm, u_top_two.low_r)
  `PAIR_LEMMA(top_high, 8 * VALUE_W, u_rm, u_top_two.high_r)
  `PAIR_LEMMA(top_row, 1, u_rm, u_top_two.row_r)
  `PAIR_LEMMA(top_in_valid, 1, u_rm, u_top_two.in_valid_r)
  `PAIR_LEMMA(top_in_first, 1, u_rm, u_top_two.in_first_r)
  `PAIR_LEMMA(top_in_last, 1, u_rm, u_top_two.in_last_r)
  `PAIR_LEMMA(top_group_valid, 1, u_rm, u_top_two.group_valid_r)
  `PAIR_LEMMA(top_group_first, 1, u_rm, u_top_two.group_first_r)
  `PAIR_LEMMA(top_group_last, 1, u_rm, u_top_two.group_last_r)
  `PAIR_LEMMA(top_run_done, 1, u_rm, u_top_two.run_done_r)
  `PAIR_LEMMA(top_sym, M, u_rm, u_top_two.sym_r)
  `PAIR_LEMMA(top_margin, MARGIN_BITS, u_rm, u_top_two.margin_r)
  `PAIR_LEMMA(top_sym_valid, 1, u_rm, u_top_two.sym_valid_r)
  `PAIR_LEMMA(top_group_00, RANK_W, u_rm, u_top_two.group_r[0][0])
  `PAIR_LEMMA(top_group_01, RANK_W, u_rm, u_top_two.group_r[0][1])
  `PAIR_LEMMA(top_group_10, RANK_W, u_rm, u_top_two.group_r[1][0])
  `PAIR_LEMMA(top_group_11, RANK_W, u_rm, u_top_two.group_r[1][1])
  `PAIR_LEMMA(top_run_0, RANK_W, u_rm, u_top_two.run_r[0])
  `PAIR_LEMMA(top_run_1, RANK_W, u_rm, u_top_two.run_r[1])

  for (genvar point = 0; point < POINTS; point++) begin : g_point
    `PAIR_LEMMA(ping, VALUE_W, u_rm, ping_r[point])
    `PAIR_LEMMA(pong, VALUE_W, u_rm, pong_r[point])
  end

  `PAIR_LEMMA(gmd_state, 6, u_gmd, u_state.state_r, 1)
  `PAIR_LEMMA(gmd_rx, N * FIELD_W, u_gmd, rx_r)
  `PAIR_LEMMA(gmd_cand, N * FIELD_W, u_gmd, cand_r)
  `PAIR_LEMMA(gmd_chosen, N * FIELD_W, u_gmd, chosen_r)
  `PAIR_LEMMA(gmd_chosen_bit, N, u_gmd, chosen_bit_r)
  `PAIR_LEMMA(gmd_level, 1, u_gmd, level_r)
  `PAIR_LEMMA(gmd_position, INDEX_W, u_gmd, position_r)
  `PAIR_LEMMA(gmd_trial, 2, u_gmd, trial_r)
  `PAIR_LEMMA(gmd_erase_count, 3, u_gmd, erase_count_r)
  `PAIR_LEMMA(gmd_pass, PASS_W, u_gmd, pass_r)
  `PAIR_LEMMA(gmd_fail, 1, u_gmd, fail_r)
  `PAIR_LEMMA(rank_used, 4, u_gmd, u_rank.used_r)
  `PAIR_LEMMA(rank_margin, 4 * MARGIN_BITS, u_gmd, u_rank.margin_r)
  `PAIR_LEMMA(rank_position, 4 * INDEX_W, u_gmd, u_rank.position_r)
  `PAIR_LEMMA(syndrome, 2 * T * FIELD_W, u_gmd, u_syndrome.syndrome_r)
  `PAIR_LEMMA(dec_state, 8, u_gmd, u_dec.u_state.state_r, 1)
  `PAIR_LEMMA(dec_step, 5, u_gmd, u_dec.step_r)
  `PAIR_LEMMA(dec_queue, 2 * T * FIELD_W, u_gmd, u_dec.queue_r)
  `PAIR_LEMMA(dec_window, 2 * T * FIELD_W, u_gmd, u_dec.window_r)
  `PAIR_LEMMA(dec_erasure, 2 * T * INDEX_W, u_gmd, u_dec.erasure_r)
  `PAIR_LEMMA(dec_erase_left, 3, u_gmd, u_dec.erase_left_r)
  `PAIR_LEMMA(dec_erase_total, 5, u_gmd, u_dec.erase_total_r)
  `PAIR_LEMMA(dec_lambda, (2 * T + 1) * FIELD_W, u_gmd, u_dec.lambda_r)
  `PAIR_LEMMA(dec_b, (2 * T + 1) * FIELD_W, u_gmd, u_dec.b_r)
  `PAIR_LEMMA(dec_omega, 2 * T * FIELD_W, u_gmd, u_dec.omega_r)
  `PAIR_LEMMA(dec_gamma, FIELD_W, u_gmd, u_dec.gamma_r)
  `PAIR_LEMMA(dec_delta, FIELD_W, u_gmd, u_dec.delta_r)
  `PAIR_LEMMA(dec_len, 5, u_gmd, u_dec.len_r)
  `PAIR_LEMMA(dec_binary, 1, u_gmd, u_dec.binary_r)
  `PAIR_LEMMA(recheck, 2 * T * FIELD_W, u_gmd, u_dec.u_recheck.syndrome_r)
  `PAIR_LEMMA(forney_valid, 1, u_gmd, u_dec.u_forney.valid_r)
  `PAIR_LEMMA(forney_root, 1, u_gmd, u_dec.u_forney.root_r, 0, 0)
  `PAIR_LEMMA(forney_odd, FIELD_W, u_gmd, u_dec.u_forney.odd_r)
  `PAIR_LEMMA(forney_omega, FIELD_W, u_gmd, u_dec.u_forney.omega_r)
  `PAIR_LEMMA(forney_valid_delay, 1, u_gmd, u_dec.u_forney.valid_delay_r)
  `PAIR_LEMMA(forney_root_delay, 1, u_gmd, u_dec.u_forney.root_delay_r, 0, 0)
  `PAIR_LEMMA(forney_omega_delay, FIELD_W, u_gmd, u_dec.u_forney.omega_delay_r)
  `PAIR_LEMMA(forney_out_valid, 1, u_gmd, u_dec.u_forney.out_valid_r)
  `PAIR_LEMMA(forney_error, FIELD_W, u_gmd, u_dec.u_forney.error_r)
  `PAIR_LEMMA(inverse_power, FIELD_W, u_gmd, u_dec.u_forney.u_inv.g_stage[0].power_r)

`undef PAIR_LEMMA
`undef PIPE_LEMMA
`undef OWN_LEMMA
