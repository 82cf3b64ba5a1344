// Command dispatcher attestation steps

module igp_dispatch_attest
  import igp_pkg::*;
  import igp_dispatch_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // State and step bookkeeping
    input  state_t  i_state,
    input  step_t   i_step,
    input  logic    i_step_en,
    input  done_t   i_done_all,
    input  status_e i_status,
    output state_t  o_state_nxt,
    output status_e o_status_nxt,
    output logic    o_step_end,

    // Command context
    input opcode_e i_opcode,
    input logic    i_seed_start,
    input logic    i_zeroize_active,

    // Keystream seed and clear
    output logic o_ks_seed,
    output logic o_ks_clear,

    // Keccak unit and the vault's root stream
    output logic           o_kc_start,
    output keccak_mode_e   o_kc_mode,
    output keccak_client_e o_kc_client,
    output logic           o_root_stream,

    // Public-key engine
    output logic                                   o_pka_start,
    output pka_step_e                              o_pka_step,
    output pka_hash_e                              o_pka_hash,
    input  unit_status_e                           i_pka_status,
    input  logic         [NUM_PKA_CHECKS-1:0][1:0] i_pka_codes,

    // Ranged wipe of every work RAM row
    output logic o_range_wipe
);

  // Engine result. A status outside the command's set, or any check code other than
  // good, can only come from a fault. Only a signature can end with r or s zero.
  function automatic status_e engine_result(input unit_status_e status, input logic all_good,
                                            input logic signature);
    if (!all_good) begin
      return ST_ERR_FAULT;
    end
    case (status)
      UNIT_OK:    return ST_OK;
      UNIT_RETRY: return signature ? ST_ERR_RETRY : ST_ERR_FAULT;
      default:    return ST_ERR_FAULT;
    endcase
  endfunction

  state_t state_r;
  state_t state_nxt;
  status_e status_nxt;
  logic step_end;
  logic step_ready;
  logic codes_good;
  logic sign;
  logic measure;

  // Unit controls, registered so every pulse lasts exactly one cycle
  logic ks_seed_r, ks_seed_nxt;
  logic ks_clear_r, ks_clear_nxt;
  logic kc_start_r, kc_start_nxt;
  keccak_mode_e kc_mode_r, kc_mode_nxt;
  keccak_client_e kc_client_r, kc_client_nxt;
  logic root_stream_r, root_stream_nxt;
  logic pka_start_r, pka_start_nxt;
  pka_step_e pka_step_r, pka_step_nxt;
  pka_hash_e pka_hash_r, pka_hash_nxt;
  logic range_wipe_r, range_wipe_nxt;

  // The attest flag and the failure terms of the step belong to the other sequencer
  logic unused_step;
  assign unused_step = i_step.attest ^ i_step.puf_fail_posts ^ i_step.hlp_fail_posts ^
      i_step.check_posts;

  assign state_r = i_state;
  assign sign = (i_opcode == OP_ATTEST_SIGN);
  assign measure = (i_opcode == OP_MEASURE);
  assign step_ready = i_step_en && i_step.ends_on_done && step_done(i_done_all, i_step.need);

  always_comb begin
    codes_good = 1'b1;
    for (int unsigned check = 0; check < NUM_PKA_CHECKS; check++) begin
      if (i_pka_codes[check] != CODE_GOOD) begin
        codes_good = 1'b0;
      end
    end
  end

  // Next state and unit controls
  always_comb begin
    state_nxt       = state_r;
    status_nxt      = i_status;
    step_end        = 1'b0;

    ks_seed_nxt     = i_seed_start;
    ks_clear_nxt    = 1'b0;
    kc_start_nxt    = 1'b0;
    kc_mode_nxt     = kc_mode_r;
    kc_client_nxt   = kc_client_r;
    root_stream_nxt = 1'b0;
    pka_start_nxt   = 1'b0;
    pka_step_nxt    = pka_step_r;
    pka_hash_nxt    = pka_hash_r;
    range_wipe_nxt  = 1'b0;

    if (step_ready) begin
      step_end = 1'b1;

      // Start the next step from the state alone. Every root lane step starts the Keccak
      // unit, the vault's root stream and the engine in one cycle, and its tail step hands
      // the lane port to the engine.
      case (1'b1)
        state_r[S_A_KSEED]: begin
          pka_start_nxt = 1'b1;
          if (measure) begin
            kc_start_nxt  = 1'b1;
            kc_mode_nxt   = KM_HASH;
            kc_client_nxt = KC_PKA;
            pka_step_nxt  = PKA_HASH;
            pka_hash_nxt  = PH_MEASURE;
            state_nxt     = state_t'(1) << S_A_MEASURE;
          end else begin
            pka_step_nxt = PKA_DRAW;
            state_nxt    = state_t'(1) << S_A_DRAW;
          end
        end

        state_r[S_A_DRAW], state_r[S_A_D1_TAIL], state_r[S_A_E], state_r[S_A_K1_TAIL]: begin
          kc_start_nxt    = 1'b1;
          kc_mode_nxt     = KM_XOF;
          kc_client_nxt   = KC_VAULT;
          root_stream_nxt = 1'b1;
          pka_start_nxt   = 1'b1;
          pka_step_nxt    = PKA_HASH;
          if (state_r[S_A_DRAW]) begin
            pka_hash_nxt = PH_D1;
            state_nxt    = state_t'(1) << S_A_D1_ROOT;
          end else if (state_r[S_A_D1_TAIL]) begin
            pka_hash_nxt = PH_D2;
            state_nxt    = state_t'(1) << S_A_D2_ROOT;
          end else if (state_r[S_A_E]) begin
            pka_hash_nxt = PH_K1;
            state_nxt    = state_t'(1) << S_A_K1_ROOT;
          end else begin
            pka_hash_nxt = PH_K2;
            state_nxt    = state_t'(1) << S_A_K2_ROOT;
          end
        end

        state_r[S_A_D1_ROOT]: begin
          kc_client_nxt = KC_PKA;
          state_nxt     = state_t'(1) << S_A_D1_TAIL;
        end

        state_r[S_A_D2_ROOT]: begin
          kc_client_nxt = KC_PKA;
          state_nxt     = state_t'(1) << S_A_D2_TAIL;
        end

        state_r[S_A_K1_ROOT]: begin
          kc_client_nxt = KC_PKA;
          state_nxt     = state_t'(1) << S_A_K1_TAIL;
        end

        state_r[S_A_K2_ROOT]: begin
          kc_client_nxt = KC_PKA;
          state_nxt     = state_t'(1) << S_A_K2_TAIL;
        end

        // Hash the message M || D after both derives of d
        state_r[S_A_D2_TAIL] && sign: begin
          kc_start_nxt  = 1'b1;
          kc_mode_nxt   = KM_HASH;
          kc_client_nxt = KC_PKA;
          pka_start_nxt = 1'b1;
          pka_step_nxt  = PKA_HASH;
          pka_hash_nxt  = PH_E;
          state_nxt     = state_t'(1) << S_A_E;
        end

        // Clear the generator after the last Keccak operation and run the program
        state_r[S_A_D2_TAIL], state_r[S_A_K2_TAIL]: begin
          ks_clear_nxt  = 1'b1;
          pka_start_nxt = 1'b1;
          pka_step_nxt  = PKA_RUN;
          state_nxt     = state_t'(1) << S_A_RUN;
        end

        state_r[S_A_MEASURE]: begin
          ks_clear_nxt = 1'b1;
          status_nxt   = ST_OK;
          state_nxt    = state_t'(1) << S_POST;
        end

        // Take the engine's status with its done, then wipe every row it used
        state_r[S_A_RUN]: begin
          status_nxt     = engine_result(i_pka_status, codes_good, sign);
          range_wipe_nxt = 1'b1;
          state_nxt      = state_t'(1) << S_A_WIPE;
        end

        // Check the codes again before the post, which they must pass as well
        state_r[S_A_WIPE]: begin
          if (!codes_good) begin
            status_nxt = ST_ERR_FAULT;
          end
          state_nxt = state_t'(1) << S_POST;
        end

        default: begin
          step_end = 1'b0;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ks_seed_r     <= 1'b0;
      ks_clear_r    <= 1'b0;
      kc_start_r    <= 1'b0;
      kc_mode_r     <= KM_HASH;
      kc_client_r   <= KC_PKA;
      root_stream_r <= 1'b0;
      pka_start_r   <= 1'b0;
      pka_step_r    <= PKA_DRAW;
      pka_hash_r    <= PH_D1;
      range_wipe_r  <= 1'b0;
    end else begin
      ks_seed_r     <= ks_seed_nxt;
      ks_clear_r    <= ks_clear_nxt;
      kc_start_r    <= kc_start_nxt;
      kc_mode_r     <= kc_mode_nxt;
      kc_client_r   <= kc_client_nxt;
      root_stream_r <= root_stream_nxt;
      pka_start_r   <= pka_start_nxt;
      pka_step_r    <= pka_step_nxt;
      pka_hash_r    <= pka_hash_nxt;
      range_wipe_r  <= range_wipe_nxt;
    end
  end

  // Outputs, with every start held back during a zeroize
  assign o_state_nxt   = state_nxt;
  assign o_status_nxt  = status_nxt;
  assign o_step_end    = step_end;

  assign o_ks_seed     = ks_seed_r && !i_zeroize_active;
  assign o_ks_clear    = ks_clear_r;
  assign o_kc_start    = kc_start_r && !i_zeroize_active;
  assign o_kc_mode     = kc_mode_r;
  assign o_kc_client   = kc_client_r;
  assign o_root_stream = root_stream_r && !i_zeroize_active;
  assign o_pka_start   = pka_start_r && !i_zeroize_active;
  assign o_pka_step    = pka_step_r;
  assign o_pka_hash    = pka_hash_r;
  assign o_range_wipe  = range_wipe_r && !i_zeroize_active;

`ifndef SYNTHESIS
  // Antecedents that span an edge also check the reset, because a reset held low for one
  // edge only has risen again before the assertions run at that edge

  // A step changes nothing while it is not enabled
  a_hold_outside_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_step_en |-> (state_nxt == state_r) && (status_nxt == i_status) && !step_end);

  // Only an attestation step ends here, and every end moves to another state
  a_step_end_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_end |-> ((state_r & ATTEST_STATES) != '0) && (state_nxt != state_r));

  // The seed draw starts only from the dispatcher's request, outside every step
  a_seed_outside_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_seed_start |-> !i_step_en);

  // MEASURE runs one hash and never the program, its hash runs in no other command, and
  // ATTEST_KEY never hashes M || D
  a_measure_no_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pka_start_nxt && (pka_step_nxt != PKA_HASH || pka_hash_nxt != PH_MEASURE) |-> !measure);
  a_measure_hash_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pka_start_nxt && (pka_step_nxt == PKA_HASH) && (pka_hash_nxt == PH_MEASURE) |-> measure);
  a_key_no_message :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pka_start_nxt && (pka_step_nxt == PKA_HASH) && (pka_hash_nxt inside {PH_E, PH_K1, PH_K2})
      |-> sign);

  // The root stream and the Keccak unit start together, on the vault's lane port
  a_root_with_keccak :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      root_stream_nxt |-> kc_start_nxt && (kc_mode_nxt == KM_XOF) && (kc_client_nxt == KC_VAULT));

  // The lane port goes to the engine only once the vault has streamed the root lanes
  a_tail_after_root :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (kc_client_nxt == KC_PKA) && (kc_client_r == KC_VAULT) |-> i_done_all[D_ROOT]);

  // The engine's status is taken only with every code good and a status of its set
  a_ok_codes_good :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step_en && step_end && (state_r[S_A_RUN] || state_r[S_A_WIPE]) &&
      (status_nxt inside {ST_OK, ST_ERR_RETRY}) |-> codes_good);
`endif

endmodule
