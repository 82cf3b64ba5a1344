// Command dispatcher step sequences

module igp_dispatch_seq
  import igp_pkg::*;
  import igp_dispatch_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // State and step bookkeeping
    input  state_t  i_state,
    input  step_t   i_step,
    input  logic    i_step_en,
    input  done_t   i_done_now,
    input  done_t   i_done_all,
    input  status_e i_status,
    output state_t  o_state_nxt,
    output status_e o_status_nxt,
    output logic    o_step_end,

    // Response source, fixed while a command runs
    input logic i_ro_source,

    // Command start, zeroize and post requests
    input logic i_draw_start,
    input logic i_root_clear,
    input logic i_key_release,
    input logic i_zeroize_active,

    // Mask and keystream seeds
    output logic o_mask_seed,
    output logic o_ks_seed,

    // Response wipe
    output logic                   o_secret_clear,
    output logic                   o_range_wipe,
    output logic [WRAM_ADDR_W-1:0] o_range_first,
    output logic [WRAM_ADDR_W-1:0] o_range_last,

    // PUF sequencer
    output logic         o_puf_start,
    output logic         o_puf_store,
    input  logic         i_puf_done,
    input  unit_status_e i_puf_status,

    // Enrollment engine
    output logic o_enroll_start,
    output logic o_enroll_majority,
    output logic o_enroll_first,

    // Encoder
    output logic        o_enc_start,
    output encoder_op_e o_enc_op,

    // Helper-data manager
    output logic         o_hlp_start,
    output helper_op_e   o_hlp_op,
    input  logic         i_hlp_done,
    input  unit_status_e i_hlp_status,
    input  code_e        i_hlp_tag_code,

    // GMD sequencer
    output logic o_gmd_start,
    input  logic i_gmd_done,
    input  logic i_gmd_fail,

    // Lockstep error or keystream check flag, and the window's deferral of both
    input  logic i_window_err,
    output logic o_lockstep_defer,

    // Keccak unit
    output logic           o_kc_start,
    output keccak_mode_e   o_kc_mode,
    output keccak_client_e o_kc_client,

    // Vault
    output key_dest_e o_key_dest,
    output logic      o_root_clear,
    output logic      o_root_promote,
    output logic      o_derive_start,
    input  status_e   i_derive_check
);

  localparam int unsigned READOUT_W = $clog2(READOUTS);

  localparam state_t WINDOW_STATES = (state_t'(1) << S_R_PASS1) | (state_t'(1) << S_R_GMD1) |
      (state_t'(1) << S_R_PASS2) | (state_t'(1) << S_R_GMD2) | (state_t'(1) << S_R_KDF) |
      (state_t'(1) << S_R_HMAC) | (state_t'(1) << S_R_CHECK);

  // Map a unit's status to a result. A code outside the unit's own set can only come
  // from a fault, so it posts ERR_FAULT and never counts as success.
  function automatic status_e puf_result(input unit_status_e status);
    case (status)
      UNIT_OK:     return ST_OK;
      UNIT_POWER:  return ST_ERR_POWER;
      UNIT_HEALTH: return ST_ERR_HEALTH;
      default:     return ST_ERR_FAULT;
    endcase
  endfunction

  function automatic status_e helper_result(input unit_status_e status);
    case (status)
      UNIT_OK:     return ST_OK;
      UNIT_BUS:    return ST_ERR_BUS;
      UNIT_HEADER: return ST_ERR_HEADER;
      default:     return ST_ERR_FAULT;
    endcase
  endfunction

  function automatic status_e derive_result(input status_e status);
    case (status)
      ST_OK, ST_ERR_SLOT_LOCKED, ST_ERR_PARENT, ST_ERR_NO_ROOT: return status;
      default: return ST_ERR_FAULT;
    endcase
  endfunction

  state_t state_r;
  state_t state_nxt;
  done_t done_all;
  status_e status_nxt;
  logic step_end;
  logic [READOUT_W-1:0] readout_r;
  logic [READOUT_W-1:0] readout_nxt;
  logic gmd_fail_r;
  logic gmd_fail_nxt;
  status_e derive_status;

  // Window check
  logic in_window;
  logic window_open;
  logic [WINDOW_STAGES-1:0] stage_done;
  logic rebuild_end;
  logic window_end;
  logic window_fault;
  code_e schedule_code;
  code_e fault_code;

  // Unit controls, registered so every pulse lasts exactly one cycle
  logic puf_start_r, puf_start_nxt;
  logic puf_store_r, puf_store_nxt;
  logic enroll_start_r, enroll_start_nxt;
  logic enroll_majority_r, enroll_majority_nxt;
  logic enroll_first_r, enroll_first_nxt;
  logic enc_start_r, enc_start_nxt;
  encoder_op_e enc_op_r, enc_op_nxt;
  logic hlp_start_r, hlp_start_nxt;
  helper_op_e hlp_op_r, hlp_op_nxt;
  logic gmd_start_r, gmd_start_nxt;
  logic kc_start_r, kc_start_nxt;
  keccak_mode_e kc_mode_r, kc_mode_nxt;
  keccak_client_e kc_client_r, kc_client_nxt;
  key_dest_e key_dest_r, key_dest_nxt;
  logic mask_seed_r, mask_seed_nxt;
  logic ks_seed_r, ks_seed_nxt;
  logic root_clear_r, root_clear_nxt;
  logic root_promote_r, root_promote_nxt;
  logic derive_start_r, derive_start_nxt;
  logic secret_clear_r, secret_clear_nxt;
  logic range_wipe_r, range_wipe_nxt;
  logic [WRAM_ADDR_W-1:0] range_last_r, range_last_nxt;
  logic secret_cleared_r, secret_cleared_nxt;

  logic puf_fail;
  logic hlp_fail;
  logic step_fail;
  logic step_ready;

  // The attest flag of the step selects the sequencer in igp_dispatch
  logic unused_attest;
  assign unused_attest = i_step.attest;

  assign state_r = i_state;
  assign done_all = i_done_all;
  assign puf_fail = i_puf_done && (i_puf_status != UNIT_OK);
  assign hlp_fail = i_hlp_done && (i_hlp_status != UNIT_OK);
  assign derive_status = derive_result(i_derive_check);

  // End the step from its registered decode: a failure it watches posts, else its dones
  // move it on
  assign step_fail = i_step_en && ((i_step.puf_fail_posts && puf_fail) ||
      (i_step.hlp_fail_posts && hlp_fail) || (i_step.check_posts && (derive_status != ST_OK)));
  assign step_ready = i_step_en && i_step.ends_on_done && step_done(done_all, i_step.need);

  // Window opening and stage ends
  assign in_window = (state_r & WINDOW_STATES) != '0;
  assign window_open = i_step_en && state_r[S_R_FETCH] && !hlp_fail &&
      step_done(done_all, done_bit(D_HLP));
  assign stage_done[STAGE_PASS1] = i_step_en && state_r[S_R_PASS1] &&
      step_done(done_all, done_bit(D_PASS));
  assign stage_done[STAGE_GMD1] = i_step_en && state_r[S_R_GMD1] &&
      step_done(done_all, done_bit(D_LEVEL) | done_bit(D_HLP) | done_bit(D_KC));
  assign stage_done[STAGE_PASS2] = i_step_en && state_r[S_R_PASS2] &&
      step_done(done_all, done_bit(D_ENC));
  assign stage_done[STAGE_GMD2] = i_step_en && state_r[S_R_GMD2] &&
      step_done(done_all, done_bit(D_GMD));
  assign stage_done[STAGE_KDF] = i_step_en && state_r[S_R_KDF] &&
      step_done(done_all, done_bit(D_KC) | done_bit(D_ENC));
  assign stage_done[STAGE_HMAC] = i_step_en && state_r[S_R_HMAC] &&
      step_done(done_all, done_bit(D_KC));
  assign stage_done[STAGE_CHECK] = i_step_en && state_r[S_R_CHECK] && i_done_now[D_HLP];

  igp_window_check u_window (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_open         (window_open),
      .i_in_window    (in_window),
      .i_stage_done   (stage_done),
      .i_hlp_fail     (hlp_fail),
      .i_tag_code     (i_hlp_tag_code),
      .i_window_err   (i_window_err),
      .o_rebuild_end  (rebuild_end),
      .o_end          (window_end),
      .o_fault        (window_fault),
      .o_schedule_code(schedule_code),
      .o_fault_code   (fault_code)
  );

  // Next state and unit controls
  always_comb begin
    state_nxt           = state_r;
    status_nxt          = i_status;
    readout_nxt         = readout_r;
    gmd_fail_nxt        = gmd_fail_r;
    step_end            = 1'b0;

    puf_start_nxt       = 1'b0;
    puf_store_nxt       = puf_store_r;
    enroll_start_nxt    = 1'b0;
    enroll_majority_nxt = enroll_majority_r;
    enroll_first_nxt    = enroll_first_r;
    enc_start_nxt       = 1'b0;
    enc_op_nxt          = enc_op_r;
    hlp_start_nxt       = 1'b0;
    hlp_op_nxt          = hlp_op_r;
    gmd_start_nxt       = 1'b0;
    kc_start_nxt        = 1'b0;
    kc_mode_nxt         = kc_mode_r;
    kc_client_nxt       = kc_client_r;
    key_dest_nxt        = key_dest_r;
    mask_seed_nxt       = 1'b0;
    ks_seed_nxt         = 1'b0;
    root_clear_nxt      = 1'b0;
    root_promote_nxt    = 1'b0;
    derive_start_nxt    = 1'b0;
    secret_clear_nxt    = 1'b0;
    range_wipe_nxt      = 1'b0;
    range_last_nxt      = range_last_r;

    if (i_gmd_done) begin
      gmd_fail_nxt = i_gmd_fail;
    end

    // Apply the requests of the command context, which never meet a step
    if (i_draw_start) begin
      enc_start_nxt = 1'b1;
      enc_op_nxt    = ENC_DRAW;
    end
    if (i_root_clear) begin
      root_clear_nxt = 1'b1;
    end
    if (i_key_release) begin
      key_dest_nxt = KD_NONE;
    end

    if (i_step_en) begin
      // Wipe the response once the last lane of it has gone to the KDF
      if (state_r[S_E_KDF] && i_done_now[D_ENROLL] && !secret_cleared_r) begin
        secret_clear_nxt = 1'b1;
        range_wipe_nxt   = 1'b1;
        range_last_nxt   = WRAM_ADDR_W'(ENROLL_SECRET_LAST);
      end

      // Clear the response once, at the first of the rebuild's done and its scheduled end
      // count. A second ranged wipe would restart the first from its first row and keep
      // the last rows set past their bound.
      if (state_r[S_R_KDF] && (i_done_now[D_ENC] || rebuild_end) && !secret_cleared_r) begin
        secret_clear_nxt = 1'b1;
        range_wipe_nxt   = 1'b1;
        range_last_nxt   = WRAM_ADDR_W'(RECON_SECRET_LAST);
      end

      // Post a failed step, clearing the root in a reconstruct
      if (step_fail) begin
        if (i_step.puf_fail_posts) begin
          status_nxt = puf_result(i_puf_status);
        end else if (i_step.hlp_fail_posts) begin
          status_nxt = helper_result(i_hlp_status);
        end else begin
          status_nxt = derive_status;
        end
        if (state_r[S_R_READ] || state_r[S_R_FETCH]) begin
          root_clear_nxt = 1'b1;
        end
        state_nxt = state_t'(1) << S_POST;
        step_end  = 1'b1;
      end else if (step_ready) begin
        step_end = 1'b1;

        // Start the next step. The case reads the state alone, so it settles early and
        // only the step end waits for the done pulses.
        case (1'b1)
          // Enroll
          state_r[S_E_DRAW]: begin
            mask_seed_nxt = 1'b1;
            state_nxt     = state_t'(1) << S_E_SEED;
          end

          state_r[S_E_SEED]: begin
            ks_seed_nxt = 1'b1;
            state_nxt   = state_t'(1) << S_E_KSEED;
          end

          state_r[S_E_KSEED]: begin
            enroll_start_nxt    = 1'b1;
            enroll_majority_nxt = 1'b0;
            enroll_first_nxt    = 1'b1;
            puf_start_nxt       = 1'b1;
            puf_store_nxt       = 1'b0;
            readout_nxt         = '0;
            state_nxt           = state_t'(1) << S_E_READ;
          end

          state_r[S_E_READ]: begin
            enroll_start_nxt = 1'b1;
            enroll_first_nxt = 1'b0;
            // Go to the majority after the one RO readout, or after the 16th SRAM one
            if (i_ro_source || (readout_r == READOUT_W'(READOUTS - 1))) begin
              enroll_majority_nxt = 1'b1;
              kc_start_nxt        = 1'b1;
              kc_mode_nxt         = KM_KDF;
              kc_client_nxt       = KC_ENROLL;
              key_dest_nxt        = KD_NONE;
              state_nxt           = state_t'(1) << S_E_KDF;
            end else begin
              puf_start_nxt = 1'b1;
              readout_nxt   = readout_r + READOUT_W'(1'b1);
            end
          end

          state_r[S_E_KDF]: begin
            hlp_start_nxt = 1'b1;
            hlp_op_nxt    = HLP_HEADER;
            state_nxt     = state_t'(1) << S_E_HEADER;
          end

          state_r[S_E_HEADER]: begin
            hlp_start_nxt = 1'b1;
            hlp_op_nxt    = HLP_DIGEST;
            kc_start_nxt  = 1'b1;
            kc_mode_nxt   = KM_DIGEST;
            kc_client_nxt = KC_HELPER;
            state_nxt     = state_t'(1) << S_E_DIGEST;
          end

          state_r[S_E_DIGEST]: begin
            kc_start_nxt = 1'b1;
            kc_mode_nxt  = KM_HMAC;
            state_nxt    = state_t'(1) << S_E_HMAC;
          end

          state_r[S_E_HMAC]: begin
            hlp_start_nxt = 1'b1;
            hlp_op_nxt    = HLP_TAG_WRITE;
            state_nxt     = state_t'(1) << S_E_TAG;
          end

          state_r[S_E_TAG]: begin
            hlp_start_nxt = 1'b1;
            hlp_op_nxt    = HLP_STORE;
            state_nxt     = state_t'(1) << S_E_STORE;
          end

          state_r[S_E_STORE]: begin
            state_nxt = state_t'(1) << S_POST;
          end

          // Reconstruct before the window
          state_r[S_R_DRAW]: begin
            mask_seed_nxt = 1'b1;
            state_nxt     = state_t'(1) << S_R_SEED;
          end

          state_r[S_R_SEED]: begin
            ks_seed_nxt = 1'b1;
            state_nxt   = state_t'(1) << S_R_KSEED;
          end

          state_r[S_R_KSEED]: begin
            puf_start_nxt = 1'b1;
            puf_store_nxt = 1'b1;
            state_nxt     = state_t'(1) << S_R_READ;
          end

          state_r[S_R_READ]: begin
            hlp_start_nxt = 1'b1;
            hlp_op_nxt    = HLP_FETCH;
            state_nxt     = state_t'(1) << S_R_FETCH;
          end

          // Open the window: both feed passes and the digest side by side. The encoder
          // holds the level-2 blocks until the pair's level-1 done by itself.
          state_r[S_R_FETCH]: begin
            gmd_start_nxt = 1'b1;
            enc_start_nxt = 1'b1;
            enc_op_nxt    = ENC_FEED;
            hlp_start_nxt = 1'b1;
            hlp_op_nxt    = HLP_DIGEST;
            kc_start_nxt  = 1'b1;
            kc_mode_nxt   = KM_DIGEST;
            kc_client_nxt = KC_HELPER;
            state_nxt     = state_t'(1) << S_R_PASS1;
          end

          // Decode steps, which start nothing and only check their ends
          state_r[S_R_PASS1]: begin
            state_nxt = state_t'(1) << S_R_GMD1;
          end

          state_r[S_R_GMD1]: begin
            state_nxt = state_t'(1) << S_R_PASS2;
          end

          state_r[S_R_PASS2]: begin
            state_nxt = state_t'(1) << S_R_GMD2;
          end

          // KDF and rebuild once both levels are decoded
          state_r[S_R_GMD2]: begin
            kc_start_nxt  = 1'b1;
            kc_mode_nxt   = KM_KDF;
            kc_client_nxt = KC_ENCODER;
            key_dest_nxt  = KD_ROOT;
            enc_start_nxt = 1'b1;
            enc_op_nxt    = ENC_REBUILD;
            state_nxt     = state_t'(1) << S_R_KDF;
          end

          state_r[S_R_KDF]: begin
            kc_start_nxt  = 1'b1;
            kc_mode_nxt   = KM_HMAC;
            kc_client_nxt = KC_HELPER;
            key_dest_nxt  = KD_NONE;
            state_nxt     = state_t'(1) << S_R_HMAC;
          end

          state_r[S_R_HMAC]: begin
            hlp_start_nxt = 1'b1;
            hlp_op_nxt    = HLP_TAG_CHECK;
            state_nxt     = state_t'(1) << S_R_CHECK;
          end

          // Derive, seeding the keystream only once the checks pass
          state_r[S_D_CHECK]: begin
            ks_seed_nxt = 1'b1;
            state_nxt   = state_t'(1) << S_D_KSEED;
          end

          state_r[S_D_KSEED]: begin
            kc_start_nxt     = 1'b1;
            kc_mode_nxt      = KM_DERIVE;
            kc_client_nxt    = KC_VAULT;
            key_dest_nxt     = KD_SLOT;
            derive_start_nxt = 1'b1;
            state_nxt        = state_t'(1) << S_D_RUN;
          end

          state_r[S_D_RUN]: begin
            key_dest_nxt = KD_NONE;
            state_nxt    = state_t'(1) << S_POST;
          end
        endcase
      end
      // Post at the end count from any window state. A forced post starts nothing more and
      // gives the key destination back.
      if (window_end) begin
        kc_start_nxt   = 1'b0;
        enc_start_nxt  = 1'b0;
        hlp_start_nxt  = 1'b0;
        key_dest_nxt   = KD_NONE;
        root_clear_nxt = 1'b1;
        if (window_fault) begin
          status_nxt = ST_ERR_FAULT;
        end else if (gmd_fail_r) begin
          status_nxt = ST_ERR_DECODE;
        end else if (i_hlp_tag_code != CODE_GOOD) begin
          status_nxt = ST_ERR_TAG;
        end else begin
          status_nxt       = ST_OK;
          root_clear_nxt   = 1'b0;
          root_promote_nxt = 1'b1;
        end
        state_nxt = state_t'(1) << S_POST;
        step_end  = 1'b1;
      end
    end

    // Note the response clear until the KDF state is left
    secret_cleared_nxt = (state_r[S_E_KDF] || state_r[S_R_KDF]) &&
        (secret_cleared_r || secret_clear_nxt);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      readout_r         <= '0;
      gmd_fail_r        <= 1'b0;
      puf_start_r       <= 1'b0;
      puf_store_r       <= 1'b0;
      enroll_start_r    <= 1'b0;
      enroll_majority_r <= 1'b0;
      enroll_first_r    <= 1'b0;
      enc_start_r       <= 1'b0;
      enc_op_r          <= ENC_DRAW;
      hlp_start_r       <= 1'b0;
      hlp_op_r          <= HLP_HEADER;
      gmd_start_r       <= 1'b0;
      kc_start_r        <= 1'b0;
      kc_mode_r         <= KM_DIGEST;
      kc_client_r       <= KC_ENROLL;
      key_dest_r        <= KD_NONE;
      mask_seed_r       <= 1'b0;
      ks_seed_r         <= 1'b0;
      root_clear_r      <= 1'b0;
      root_promote_r    <= 1'b0;
      derive_start_r    <= 1'b0;
      secret_clear_r    <= 1'b0;
      range_wipe_r      <= 1'b0;
      range_last_r      <= '0;
      secret_cleared_r  <= 1'b0;
    end else begin
      readout_r         <= readout_nxt;
      gmd_fail_r        <= gmd_fail_nxt;
      puf_start_r       <= puf_start_nxt;
      puf_store_r       <= puf_store_nxt;
      enroll_start_r    <= enroll_start_nxt;
      enroll_majority_r <= enroll_majority_nxt;
      enroll_first_r    <= enroll_first_nxt;
      enc_start_r       <= enc_start_nxt;
      enc_op_r          <= enc_op_nxt;
      hlp_start_r       <= hlp_start_nxt;
      hlp_op_r          <= hlp_op_nxt;
      gmd_start_r       <= gmd_start_nxt;
      kc_start_r        <= kc_start_nxt;
      kc_mode_r         <= kc_mode_nxt;
      kc_client_r       <= kc_client_nxt;
      key_dest_r        <= key_dest_nxt;
      mask_seed_r       <= mask_seed_nxt;
      ks_seed_r         <= ks_seed_nxt;
      root_clear_r      <= root_clear_nxt;
      root_promote_r    <= root_promote_nxt;
      derive_start_r    <= derive_start_nxt;
      secret_clear_r    <= secret_clear_nxt;
      range_wipe_r      <= range_wipe_nxt;
      range_last_r      <= range_last_nxt;
      secret_cleared_r  <= secret_cleared_nxt;
    end
  end

  // Outputs, with every start held back during a zeroize
  assign o_state_nxt       = state_nxt;
  assign o_status_nxt      = status_nxt;
  assign o_step_end        = step_end;

  assign o_mask_seed       = mask_seed_r && !i_zeroize_active;
  assign o_ks_seed         = ks_seed_r && !i_zeroize_active;
  assign o_puf_start       = puf_start_r && !i_zeroize_active;
  assign o_puf_store       = puf_store_r;
  assign o_enroll_start    = enroll_start_r && !i_zeroize_active;
  assign o_enroll_majority = enroll_majority_r;
  assign o_enroll_first    = enroll_first_r;
  assign o_enc_start       = enc_start_r && !i_zeroize_active;
  assign o_enc_op          = enc_op_r;
  assign o_hlp_start       = hlp_start_r && !i_zeroize_active;
  assign o_hlp_op          = hlp_op_r;
  assign o_gmd_start       = gmd_start_r && !i_zeroize_active;
  assign o_kc_start        = kc_start_r && !i_zeroize_active;
  assign o_kc_mode         = kc_mode_r;
  assign o_kc_client       = kc_client_r;
  assign o_key_dest        = key_dest_r;
  assign o_root_clear      = root_clear_r && !i_zeroize_active;
  assign o_root_promote    = root_promote_r && !i_zeroize_active;
  assign o_derive_start    = derive_start_r && !i_zeroize_active;
  assign o_secret_clear    = secret_clear_r;
  assign o_range_wipe      = range_wipe_r && !i_zeroize_active;
  assign o_range_first     = WRAM_ADDR_W'(SECRET_ROW0);
  assign o_range_last      = range_last_r;
  assign o_lockstep_defer  = in_window;

`ifndef SYNTHESIS
  // Antecedents that span an edge also check the reset, because a reset held low for one
  // edge only has risen again before the assertions run at that edge

  // Context requests and steps never meet in one cycle
  a_request_outside_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_draw_start || i_root_clear || i_key_release) |-> !(i_step_en && ((state_r & STEP_STATES) != '0)));

  // A step changes nothing while it is not enabled
  a_hold_outside_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_step_en |-> (state_nxt == state_r) && (status_nxt == i_status) && !step_end);

  // An RO enroll starts no second readout
  a_ro_one_readout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ro_source && state_r[S_E_READ] |-> !puf_start_nxt);

  // A unit status outside the unit's set ends the step with ERR_FAULT
  a_puf_fault_posted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step_en && (state_r[S_E_READ] || state_r[S_R_READ]) && i_puf_done &&
      !(i_puf_status inside {UNIT_OK, UNIT_POWER, UNIT_HEALTH}) |->
      (status_nxt == ST_ERR_FAULT) && state_nxt[S_POST]);
  a_helper_fault_posted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step_en && (state_r[S_E_HEADER] || state_r[S_E_DIGEST] || state_r[S_E_TAG] ||
      state_r[S_E_STORE] || state_r[S_R_FETCH]) && i_hlp_done &&
      !(i_hlp_status inside {UNIT_OK, UNIT_BUS, UNIT_HEADER}) |->
      (status_nxt == ST_ERR_FAULT) && state_nxt[S_POST]);

  // A failed reconstruct step clears the root, and a helper failure in the window blocks
  // the promote
  a_read_fail_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step_en && ((state_r[S_R_READ] && puf_fail) || (state_r[S_R_FETCH] && hlp_fail)) |->
      root_clear_nxt && !root_promote_nxt);
  a_window_fault_no_promote :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      root_promote_nxt |-> !window_fault && !hlp_fail && (status_nxt == ST_OK));

  // Promote the root only with every code good
  a_promote_codes_good :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && root_promote_r |-> (schedule_code == CODE_GOOD) && (fault_code == CODE_GOOD) && $past(
      (i_hlp_tag_code == CODE_GOOD) && !i_window_err
  ));

  // Count the window apart from the check, and leave it only at its end count, where the
  // result is posted. The end count lies three cycles after the last record beat and two
  // before RESULT shows the result.
  localparam int unsigned WINDOW_END_COUNT = WINDOW_CYCLES - 5;
  localparam int unsigned WINDOW_COUNT_W = $clog2(WINDOW_CYCLES + 1);

  // A sized count, so that the idle toggle count sees its bits
  logic [WINDOW_COUNT_W-1:0] window_cycles;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_cycles <= '0;
    end else if (window_open) begin
      window_cycles <= WINDOW_COUNT_W'(1);
    end else if (in_window) begin
      window_cycles <= window_cycles + WINDOW_COUNT_W'(1);
    end else begin
      window_cycles <= '0;
    end
  end

  a_window_left_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_window && i_step_en && ((state_nxt & WINDOW_STATES) == '0) |->
      window_end && (window_cycles == WINDOW_COUNT_W'(WINDOW_END_COUNT)));
  a_window_posts_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && in_window && i_step_en && window_end |=> state_r[S_POST]);
  // Only a step state ends a step
  a_step_end_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_ready || step_fail |-> ((state_r & STEP_STATES) != '0));
  a_derive_fault_no_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      derive_start_nxt |-> (i_derive_check == ST_OK));
`endif

endmodule
