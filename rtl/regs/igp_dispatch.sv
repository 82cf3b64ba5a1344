// Command dispatcher

module igp_dispatch
  import igp_pkg::*;
  import igp_dispatch_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Command and result queues
    input  logic           i_cmd_empty,
    input  command_t       i_cmd_head,
    input  logic     [2:0] i_cmd_count,
    output logic           o_cmd_pop,
    output logic           o_cmd_flush,
    input  logic           i_res_full,
    output logic           o_res_push,
    output result_t        o_res_data,

    // Status
    output logic       o_running,
    output logic       o_active,
    output logic       o_locked,
    output logic [2:0] o_discarded,
    output logic       o_dispatch_idle,

    // Response source
    input logic i_ro_source,

    // Zeroize and alerts
    input logic i_zeroize_start,
    input logic i_zeroize_active,
    input logic i_fatal,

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

    // Decoder pair: the last level-1 transfer, the level-1 done and the decode's done
    output logic o_gmd_start,
    input  logic i_pass_done,
    input  logic i_level_done,
    input  logic i_gmd_done,
    input  logic i_gmd_fail,
    input  logic i_gmd_busy,
    input  logic i_rm_busy,

    // Decoder pair lockstep error or keystream check flag, which the window defers
    input  logic i_window_err,
    output logic o_lockstep_defer,

    // Keccak unit
    output logic           o_kc_start,
    output keccak_mode_e   o_kc_mode,
    output keccak_client_e o_kc_client,
    input  logic           i_kc_done,
    input  logic           i_kc_busy,

    // Vault, whose busy flag is its control state's alone, without the sideload ports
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
    input  logic                     i_root_valid,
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

    // ATTEST_OUT clear at the start of an attest command
    output logic o_attest_start,

    // State checks
    output logic o_fsm_err,
    output logic o_fsm_mismatch
);

  function automatic logic is_onehot(input state_t state);
    return (state != '0) && ((state & (state - state_t'(1))) == '0);
  endfunction

  // Duplicated state register
  state_t state_r;
  state_t state_copy_r;
  state_t state_nxt;

  igp_flop #(
      .WIDTH      (NUM_STATES),
      .RESET_VALUE(STATE_RESET)
  ) u_state (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (state_nxt),
      .o_q    (state_r)
  );

  igp_flop #(
      .WIDTH      (NUM_STATES),
      .RESET_VALUE(STATE_RESET)
  ) u_state_copy (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (state_nxt),
      .o_q    (state_copy_r)
  );

  // Register the step decode beside the state, so that a step ends on flops and done
  // pulses alone and the decode stays off the path into the state. A step register that
  // disagrees with the state counts as a mismatch.
  step_t step_r;

  igp_flop #(
      .WIDTH      ($bits(step_t)),
      .RESET_VALUE('0)
  ) u_step (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (step_decode(state_nxt)),
      .o_q    (step_r)
  );

  assign o_fsm_err      = !is_onehot(state_r) || !is_onehot(state_copy_r);
  assign o_fsm_mismatch = (state_r != state_copy_r) || (step_r != step_decode(state_r));

  // Command context and step tracking
  command_t cmd_r;
  command_t cmd_nxt;
  logic cmd_active_r;
  logic cmd_active_nxt;
  status_e status_r;
  status_e status_nxt;
  logic locked_r;
  logic locked_nxt;
  logic [2:0] discarded_r;
  logic [2:0] discarded_nxt;
  done_t done_seen_r;
  done_t done_seen_nxt;
  done_t done_now;
  done_t done_all;
  logic wipe_seen_r;
  logic wipe_seen_nxt;

  // Step sequences
  state_t seq_state_nxt;
  status_e seq_status_nxt;
  logic seq_step_end;
  state_t attest_state_nxt;
  status_e attest_status_nxt;
  logic attest_step_end;
  logic step_en;
  logic seed_start;
  logic draw_start;
  logic root_clear_req;
  logic key_release;

  // Unit controls of both step sequencers
  logic seq_kc_start;
  keccak_mode_e seq_kc_mode;
  keccak_client_e seq_kc_client;
  logic seq_ks_seed;
  logic seq_range_wipe;
  logic [WRAM_ADDR_W-1:0] seq_range_first;
  logic [WRAM_ADDR_W-1:0] seq_range_last;
  logic attest_kc_start;
  keccak_mode_e attest_kc_mode;
  keccak_client_e attest_kc_client;
  logic attest_ks_seed;
  logic attest_ks_clear;
  logic attest_range_wipe;

  // Clean-up controls, registered so every pulse lasts exactly one cycle
  logic unit_clear_r, unit_clear_nxt;
  logic wram_wipe_r, wram_wipe_nxt;

  logic units_busy;
  logic head_attest;
  logic can_start;
  logic step_end;

  assign done_now = {
    i_range_done,
    i_root_stream_done,
    i_pka_done,
    i_level_done,
    i_pass_done,
    i_ks_seed_done,
    i_derive_done,
    i_mask_seed_done,
    i_kc_done,
    i_gmd_done,
    i_hlp_done,
    i_enc_done,
    i_enroll_done,
    i_puf_done
  };
  assign done_all = done_seen_r | done_now;

  assign units_busy = i_puf_busy | i_enroll_busy | i_enc_busy | i_hlp_busy | i_gmd_busy |
      i_rm_busy | i_kc_busy | i_vault_fsm_busy | i_pka_busy;

  assign head_attest = i_cmd_head.opcode inside {OP_ATTEST_KEY, OP_ATTEST_SIGN};

  assign can_start = !i_cmd_empty && !i_res_full && !i_wipe_busy && !i_zeroize_active && !i_fatal;

  // Hand the step states to the sequencer unless a zeroize starts
  assign step_en = !i_zeroize_start && !state_r[S_IDLE];

  // Next state, context and clean-up controls
  always_comb begin
    state_nxt      = state_r;
    cmd_nxt        = cmd_r;
    cmd_active_nxt = cmd_active_r;
    status_nxt     = status_r;
    locked_nxt     = locked_r;
    discarded_nxt  = discarded_r;
    wipe_seen_nxt  = wipe_seen_r;
    step_end       = 1'b0;

    draw_start     = 1'b0;
    seed_start     = 1'b0;
    root_clear_req = 1'b0;
    key_release    = 1'b0;
    unit_clear_nxt = 1'b0;
    wram_wipe_nxt  = 1'b0;

    o_cmd_pop      = 1'b0;
    o_cmd_flush    = 1'b0;
    o_res_push     = 1'b0;

    if (i_zeroize_start) begin
      // Abandon the running command and flush the queue
      state_nxt      = state_t'(1) << S_Z_CLEAR;
      o_cmd_flush    = 1'b1;
      discarded_nxt  = 3'(cmd_active_r) + i_cmd_count;
      cmd_active_nxt = 1'b0;
      key_release    = 1'b1;
      unit_clear_nxt = 1'b1;
      step_end       = 1'b1;
    end else begin
      case (1'b1)
        state_r[S_IDLE]: begin
          if (can_start) begin
            o_cmd_pop      = 1'b1;
            cmd_nxt        = i_cmd_head;
            cmd_active_nxt = 1'b1;
            step_end       = 1'b1;
            status_nxt     = ST_OK;
            // LOCK refuses neither attest command, which need the root instead
            if (i_cmd_head.opcode == OP_LOCK) begin
              locked_nxt = 1'b1;
              state_nxt  = state_t'(1) << S_POST;
            end else if (locked_r && !head_attest) begin
              status_nxt = ST_ERR_LOCKED;
              state_nxt  = state_t'(1) << S_POST;
            end else if (head_attest && !i_root_valid) begin
              status_nxt = ST_ERR_NO_ROOT;
              state_nxt  = state_t'(1) << S_POST;
            end else if (head_attest || (i_cmd_head.opcode == OP_MEASURE)) begin
              seed_start = 1'b1;
              state_nxt  = state_t'(1) << S_A_KSEED;
            end else if (i_cmd_head.opcode == OP_ENROLL) begin
              draw_start = 1'b1;
              state_nxt  = state_t'(1) << S_E_DRAW;
            end else if (i_cmd_head.opcode == OP_RECONSTRUCT) begin
              root_clear_req = 1'b1;
              draw_start     = 1'b1;
              state_nxt      = state_t'(1) << S_R_DRAW;
            end else begin
              state_nxt = state_t'(1) << S_D_CHECK;
            end
          end
        end

        // Enroll, reconstruct and derive
        ((state_r & STEP_STATES) != '0): begin
          state_nxt  = seq_state_nxt;
          status_nxt = seq_status_nxt;
          step_end   = seq_step_end;
        end

        // MEASURE, ATTEST_KEY and ATTEST_SIGN
        ((state_r & ATTEST_STATES) != '0): begin
          state_nxt  = attest_state_nxt;
          status_nxt = attest_status_nxt;
          step_end   = attest_step_end;
        end

        // Post the result, then clear and wipe after enroll and reconstruct. An attest
        // command has wiped its rows before the post, so only the clear follows it.
        state_r[S_POST]: begin
          o_res_push     = 1'b1;
          cmd_active_nxt = 1'b0;
          key_release    = 1'b1;
          step_end       = 1'b1;
          if ((cmd_r.opcode inside {OP_ENROLL, OP_RECONSTRUCT}) && (status_r != ST_ERR_LOCKED)) begin
            unit_clear_nxt = 1'b1;
            wram_wipe_nxt  = 1'b1;
            wipe_seen_nxt  = 1'b0;
            state_nxt      = state_t'(1) << S_CLEAN;
          end else if ((cmd_r.opcode inside {OP_ATTEST_KEY, OP_ATTEST_SIGN, OP_MEASURE}) &&
                       !(status_r inside {ST_ERR_LOCKED, ST_ERR_NO_ROOT})) begin
            unit_clear_nxt = 1'b1;
            wipe_seen_nxt  = 1'b1;
            state_nxt      = state_t'(1) << S_CLEAN;
          end else begin
            state_nxt = state_t'(1) << S_IDLE;
          end
        end

        state_r[S_CLEAN]: begin
          if (i_wipe_busy) begin
            wipe_seen_nxt = 1'b1;
          end
          if (wipe_seen_r && !i_wipe_busy) begin
            state_nxt = state_t'(1) << S_IDLE;
          end
        end

        // Wait for every unit to settle after the zeroize clear
        state_r[S_Z_CLEAR]: begin
          state_nxt = state_t'(1) << S_Z_DRAIN;
        end

        state_r[S_Z_DRAIN]: begin
          if (!units_busy) begin
            state_nxt = state_t'(1) << S_IDLE;
          end
        end

        default: begin
          state_nxt = STATE_RESET;
        end
      endcase
    end

    if (step_end) begin
      done_seen_nxt = '0;
    end else begin
      done_seen_nxt = done_all;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_r        <= '0;
      cmd_active_r <= 1'b0;
      status_r     <= ST_OK;
      locked_r     <= 1'b0;
      discarded_r  <= '0;
      done_seen_r  <= '0;
      wipe_seen_r  <= 1'b0;
      unit_clear_r <= 1'b0;
      wram_wipe_r  <= 1'b0;
    end else begin
      cmd_r        <= cmd_nxt;
      cmd_active_r <= cmd_active_nxt;
      status_r     <= status_nxt;
      locked_r     <= locked_nxt;
      discarded_r  <= discarded_nxt;
      done_seen_r  <= done_seen_nxt;
      wipe_seen_r  <= wipe_seen_nxt;
      unit_clear_r <= unit_clear_nxt;
      wram_wipe_r  <= wram_wipe_nxt;
    end
  end

  // Outputs, with the wipe held back during a zeroize
  assign o_res_data      = '{opcode: cmd_r.opcode, status: status_r};
  assign o_running       = !state_r[S_IDLE] && !state_r[S_Z_CLEAR] && !state_r[S_Z_DRAIN];
  assign o_active        = !state_r[S_IDLE];
  assign o_locked        = locked_r;
  assign o_discarded     = discarded_r;
  assign o_dispatch_idle = state_r[S_IDLE] && !units_busy;

  assign o_wram_wipe     = wram_wipe_r && !i_zeroize_active;
  assign o_unit_clear    = unit_clear_r;

  // Clear the keystream generator in the post of a derive, and after the last Keccak
  // operation of an attest command. The derive's post is decoded from the state, because
  // the register clock may stop in the cycle after it.
  assign o_ks_clear      = (state_r[S_POST] && (cmd_r.opcode == OP_DERIVE)) || attest_ks_clear;

  // Keccak, seed and wipe controls of the two sequencers. The attest steps own the Keccak
  // select while their registered step flag is set, and no step of the other runs then.
  assign o_kc_start      = seq_kc_start || attest_kc_start;
  assign o_kc_mode       = step_r.attest ? attest_kc_mode : seq_kc_mode;
  assign o_kc_client     = step_r.attest ? attest_kc_client : seq_kc_client;
  assign o_ks_seed       = seq_ks_seed || attest_ks_seed;
  assign o_range_wipe    = seq_range_wipe || attest_range_wipe;
  assign o_range_first   = attest_range_wipe ? '0 : seq_range_first;
  assign o_range_last    = attest_range_wipe ? WRAM_ADDR_W'(WRAM_ROWS - 1) : seq_range_last;

  assign o_pka_sign      = (cmd_r.opcode == OP_ATTEST_SIGN);
  assign o_attest_start  = o_cmd_pop && head_attest;

  assign o_derive_slot   = cmd_r.slot;
  assign o_derive_parent = cmd_r.parent;
  assign o_derive_policy = cmd_r.policy;
  assign o_derive_label  = cmd_r.label;

  // Enroll, reconstruct and derive steps with the unit controls
  igp_dispatch_seq u_seq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_state          (state_r),
      .i_step           (step_r),
      .i_step_en        (step_en && !step_r.attest),
      .i_done_now       (done_now),
      .i_done_all       (done_all),
      .i_status         (status_r),
      .o_state_nxt      (seq_state_nxt),
      .o_status_nxt     (seq_status_nxt),
      .o_step_end       (seq_step_end),
      .i_ro_source      (i_ro_source),
      .i_draw_start     (draw_start),
      .i_root_clear     (root_clear_req),
      .i_key_release    (key_release),
      .i_zeroize_active (i_zeroize_active),
      .o_mask_seed      (o_mask_seed),
      .o_ks_seed        (seq_ks_seed),
      .o_secret_clear   (o_secret_clear),
      .o_range_wipe     (seq_range_wipe),
      .o_range_first    (seq_range_first),
      .o_range_last     (seq_range_last),
      .o_puf_start      (o_puf_start),
      .o_puf_store      (o_puf_store),
      .i_puf_done       (i_puf_done),
      .i_puf_status     (i_puf_status),
      .o_enroll_start   (o_enroll_start),
      .o_enroll_majority(o_enroll_majority),
      .o_enroll_first   (o_enroll_first),
      .o_enc_start      (o_enc_start),
      .o_enc_op         (o_enc_op),
      .o_hlp_start      (o_hlp_start),
      .o_hlp_op         (o_hlp_op),
      .i_hlp_done       (i_hlp_done),
      .i_hlp_status     (i_hlp_status),
      .i_hlp_tag_code   (i_hlp_tag_code),
      .o_gmd_start      (o_gmd_start),
      .i_gmd_done       (i_gmd_done),
      .i_gmd_fail       (i_gmd_fail),
      .i_window_err     (i_window_err),
      .o_lockstep_defer (o_lockstep_defer),
      .o_kc_start       (seq_kc_start),
      .o_kc_mode        (seq_kc_mode),
      .o_kc_client      (seq_kc_client),
      .o_key_dest       (o_key_dest),
      .o_root_clear     (o_root_clear),
      .o_root_promote   (o_root_promote),
      .o_derive_start   (o_derive_start),
      .i_derive_check   (i_derive_check)
  );

  // MEASURE, ATTEST_KEY and ATTEST_SIGN steps with the engine's controls
  igp_dispatch_attest u_attest (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_state         (state_r),
      .i_step          (step_r),
      .i_step_en       (step_en && step_r.attest),
      .i_done_all      (done_all),
      .i_status        (status_r),
      .o_state_nxt     (attest_state_nxt),
      .o_status_nxt    (attest_status_nxt),
      .o_step_end      (attest_step_end),
      .i_opcode        (cmd_r.opcode),
      .i_seed_start    (seed_start),
      .i_zeroize_active(i_zeroize_active),
      .o_ks_seed       (attest_ks_seed),
      .o_ks_clear      (attest_ks_clear),
      .o_kc_start      (attest_kc_start),
      .o_kc_mode       (attest_kc_mode),
      .o_kc_client     (attest_kc_client),
      .o_root_stream   (o_root_stream),
      .o_pka_start     (o_pka_start),
      .o_pka_step      (o_pka_step),
      .o_pka_hash      (o_pka_hash),
      .i_pka_status    (i_pka_status),
      .i_pka_codes     (i_pka_codes),
      .o_range_wipe    (attest_range_wipe)
  );

`ifndef SYNTHESIS
  // Antecedents that span an edge also check the reset, because a reset held low for one
  // edge only has risen again before the assertions run at that edge

  // One-hot state in both copies, and the step register as decoded from it
  a_state_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_onehot(state_r) && !o_fsm_mismatch);

  // Every move between step states ends the step, so no done pulse is carried over
  a_step_change_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((state_r & (STEP_STATES | ATTEST_STATES)) != '0) && (state_nxt != state_r) |-> step_end);

  // At most one command at a time
  a_pop_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_pop |-> !cmd_active_r);
  a_active_in_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r[S_IDLE] |-> !cmd_active_r);
  a_push_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res_push |-> cmd_active_r && !i_res_full);
  a_no_start_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_pop |-> !i_fatal && !i_zeroize_active && !i_wipe_busy);

  // Key destination only in reconstruct stage 2 and in a derive
  a_key_dest_root :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_key_dest == KD_ROOT) |-> state_r[S_R_KDF]);
  a_key_dest_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_key_dest == KD_SLOT) |-> state_r[S_D_RUN]);

  // Window stages move on done pulses, or to the post at the end count, which then clears
  // or promotes the root
  a_window_pass1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r[S_R_PASS1] && !i_zeroize_start && !state_nxt[S_R_PASS1] |->
      state_nxt[S_POST] || (state_nxt[S_R_GMD1] && step_done(done_all, done_bit(D_PASS))));
  a_window_gmd1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r[S_R_GMD1] && !i_zeroize_start && !state_nxt[S_R_GMD1] |->
      state_nxt[S_POST] || (state_nxt[S_R_PASS2] && step_done(
      done_all, done_bit(D_LEVEL) | done_bit(D_HLP) | done_bit(D_KC)
  )));
  a_window_pass2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r[S_R_PASS2] && !i_zeroize_start && !state_nxt[S_R_PASS2] |->
      state_nxt[S_POST] || (state_nxt[S_R_GMD2] && step_done(done_all, done_bit(D_ENC))));
  a_window_gmd2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r[S_R_GMD2] && !i_zeroize_start && !state_nxt[S_R_GMD2] |->
      state_nxt[S_POST] || (state_nxt[S_R_KDF] && step_done(done_all, done_bit(D_GMD))));
  a_window_kdf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r[S_R_KDF] && !i_zeroize_start && !state_nxt[S_R_KDF] |->
      state_nxt[S_POST] || (state_nxt[S_R_HMAC] && step_done(
      done_all, done_bit(D_KC) | done_bit(D_ENC)
  )));
  a_window_hmac :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r[S_R_HMAC] && !i_zeroize_start && !state_nxt[S_R_HMAC] |->
      state_nxt[S_POST] || (state_nxt[S_R_CHECK] && (i_kc_done || done_seen_r[D_KC])));
  a_window_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r[S_R_CHECK] && !i_zeroize_start && !state_nxt[S_R_CHECK] |-> state_nxt[S_POST]);
  a_window_post :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_lockstep_defer && !i_zeroize_start && state_nxt[S_POST] |=>
      i_zeroize_active || (o_root_clear != o_root_promote));

  // The response clear and its ranged wipe follow the KDF client's done
  a_secret_clear_in_kdf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_secret_clear |-> $past(
      state_r[S_E_KDF] || state_r[S_R_KDF]
  ));
  a_range_wipe_with_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_range_wipe && !attest_range_wipe |-> o_secret_clear);

  // The wipe of every row runs only in the wipe step of an attest command
  a_attest_wipe_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      attest_range_wipe |-> state_r[S_A_WIPE] && !o_secret_clear);

  // Nothing starts while a zeroize runs
  a_no_start_in_zeroize :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_zeroize_active |-> !(o_puf_start || o_enroll_start || o_enc_start || o_hlp_start ||
      o_gmd_start || o_kc_start || o_derive_start || o_mask_seed || o_ks_seed ||
      o_root_promote || o_root_stream || o_pka_start || o_range_wipe));

  // A step that posts leaves no done behind
  a_post_no_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && state_r[S_POST] |-> (done_seen_r == '0));

  // Post cycle always pushes unless a zeroize abandons it
  a_post_pushes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r[S_POST] |-> o_res_push || i_zeroize_start);

  // Only codes of the status table are posted
  a_result_defined :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_res_push |-> (status_r <= ST_ERR_RETRY));

  // Units report known status codes
  a_puf_status_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_puf_done |-> (i_puf_status inside {UNIT_OK, UNIT_POWER, UNIT_HEALTH}));
  a_hlp_status_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hlp_done |-> (i_hlp_status inside {UNIT_OK, UNIT_BUS, UNIT_HEADER}));

  // The two sequencers never drive a Keccak start, seed or wipe in the same cycle
  a_one_sequencer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((seq_kc_start || seq_ks_seed || seq_range_wipe) &&
        (attest_kc_start || attest_ks_seed || attest_range_wipe)));

  // An attest command checks its root, draws nothing when refused, and posts only the
  // codes of its table
  a_attest_root :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seed_start |-> (i_cmd_head.opcode == OP_MEASURE) ? !locked_r : i_root_valid);
  a_attest_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_res_push && (cmd_r.opcode inside {OP_ATTEST_KEY, OP_ATTEST_SIGN}) |->
      (status_r inside {ST_OK, ST_ERR_RETRY, ST_ERR_FAULT, ST_ERR_NO_ROOT}));
  a_measure_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_res_push && (cmd_r.opcode == OP_MEASURE) |-> (status_r inside {ST_OK, ST_ERR_LOCKED}));
  a_retry_from_attest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_res_push && (status_r == ST_ERR_RETRY) |-> (cmd_r.opcode == OP_ATTEST_SIGN));

  // The engine's status is one of its set when its program ends
  a_pka_status_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pka_done && state_r[S_A_RUN] |-> (i_pka_status inside {UNIT_OK, UNIT_RETRY, UNIT_CHECK}));
`endif

endmodule
