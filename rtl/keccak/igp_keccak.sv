// Masked Keccak hashing unit

module igp_keccak
  import igp_pkg::*;
  import igp_keccak_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_clear,
    input  logic                          i_start,
    input  keccak_mode_e                  i_mode,
    output logic                          o_busy,
    output logic                          o_done,
    input  logic                          i_lane_valid,
    input  logic         [    LANE_W-1:0] i_lane_a,
    input  logic         [    LANE_W-1:0] i_lane_b,
    input  logic                          i_lane_last,
    output logic                          o_lane_ready,
    input  logic         [CHI_RAND_W-1:0] i_rand,
    output logic                          o_key_valid,
    output logic         [     KEY_W-1:0] o_key_a,
    output logic         [     KEY_W-1:0] o_key_b,
    output logic         [     TAG_W-1:0] o_tag,
    output logic                          o_out_valid,
    output logic         [    LANE_W-1:0] o_out_a,
    output logic         [    LANE_W-1:0] o_out_b,
    output logic                          o_fsm_err
);

  localparam logic [NUM_KS-1:0] FSM_IDLE = NUM_KS'(1) << KS_IDLE;
  localparam logic [LANE_INDEX_W-1:0] LAST_RATE_LANE = LANE_INDEX_W'(RATE_LANES - 1);
  localparam logic [LANE_INDEX_W-1:0] LAST_KEY_LANE = LANE_INDEX_W'(KEY_LANES - 1);
  localparam logic [ROUND_W-1:0] LAST_ROUND = ROUND_W'(ROUNDS - 1);
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(ROUND_STEPS - 1);
  localparam int unsigned LABEL_LANES = LABEL_W / LANE_W;
  localparam int unsigned LABEL_INDEX_W = $clog2(LABEL_LANES);
  localparam int unsigned KEY_INDEX_W = $clog2(KEY_LANES);
  localparam int unsigned COLUMNS = 5;
  localparam int unsigned OUT_LANES = (HASH_LANES > XOF_LANES) ? HASH_LANES : XOF_LANES;

  // A quarter of the state is exactly one chi step's random bits
  if ($bits(quarter_t) != CHI_RAND_W) begin : g_quarter_width
    $error("quarter_t must be CHI_RAND_W bits wide");
  end

  // Every output lane must lie in the rate
  if (OUT_LANES > RATE_LANES) begin : g_out_lanes
    $error("output lanes must lie in the rate");
  end

  // Output modes and their lane counts
  function automatic logic output_mode_of(input keccak_mode_e mode);
    return (mode == KM_HASH) || (mode == KM_XOF);
  endfunction

  function automatic logic [LANE_INDEX_W-1:0] out_end_of(input keccak_mode_e mode);
    return (mode == KM_XOF) ? LANE_INDEX_W'(XOF_LANES) : LANE_INDEX_W'(HASH_LANES);
  endfunction

  logic [NUM_KS-1:0] fsm_r;
  logic [NUM_KS-1:0] fsm_nxt;

  state_t state_a_r;
  state_t state_a_nxt;
  state_t state_b_r;
  state_t state_b_nxt;
  state_t linear_a;
  state_t linear_b;

  logic [CHI_RAND_W-1:0] cross_a_r;
  logic [CHI_RAND_W-1:0] cross_a_nxt;
  logic [CHI_RAND_W-1:0] cross_b_r;
  logic [CHI_RAND_W-1:0] cross_b_nxt;

  logic [ROUND_W-1:0] round_r;
  logic [ROUND_W-1:0] round_nxt;
  logic [STEP_W-1:0] step_r;
  logic [STEP_W-1:0] step_nxt;
  logic permuting_r;
  logic permuting_nxt;
  logic done_r;
  logic done_nxt;
  logic key_valid_r;
  logic key_valid_nxt;
  logic [OUT_LANES-1:0] out_select_r;
  logic [OUT_LANES-1:0] out_select_nxt;
  logic [LANE_INDEX_W-1:0] index_r;
  logic [LANE_INDEX_W-1:0] index_nxt;
  logic [LABEL_INDEX_W-1:0] label_index_r;
  logic [LABEL_INDEX_W-1:0] label_index_nxt;
  logic outer_r;
  logic outer_nxt;
  keccak_mode_e mode_r;
  keccak_mode_e mode_nxt;

  logic [KEY_W-1:0] key_a_r;
  logic [KEY_W-1:0] key_a_nxt;
  logic [KEY_W-1:0] key_b_r;
  logic [KEY_W-1:0] key_b_nxt;
  logic [KEY_W-1:0] message_a_r;
  logic [KEY_W-1:0] message_a_nxt;
  logic [KEY_W-1:0] message_b_r;
  logic [KEY_W-1:0] message_b_nxt;
  logic [TAG_W-1:0] tag_r;
  logic [TAG_W-1:0] tag_nxt;

  logic start;
  logic lane_write;
  logic block_end;
  logic squeezed;
  logic output_mode;
  logic [LANE_INDEX_W-1:0] out_end;
  logic output_mode_nxt;
  logic [LANE_INDEX_W-1:0] out_end_nxt;
  logic out_step;
  logic finish;
  logic inner_finish;
  logic key_mode;
  logic shake;
  logic clear_state;
  logic tag_load;
  logic [KEY_W-1:0] squeeze_low_a;
  logic [KEY_W-1:0] squeeze_low_b;
  logic [KEY_W-1:0] squeeze_high_a;
  logic [KEY_W-1:0] squeeze_high_b;
  (* keep, igp_share_gate = "tag_load" *) logic [TAG_W-1:0] tag_low_a;
  (* keep, igp_share_gate = "tag_load" *) logic [TAG_W-1:0] tag_low_b;

  logic linear_step;
  logic [QUARTERS-1:0] form_select;
  logic [QUARTERS-1:0] write_select;
  logic rand_take;
  quarter_t chi_rand;
  quarter_t form_a;
  quarter_t form_b;
  quarter_t quarter_a;
  quarter_t quarter_b;
  quarter_t chi_a;
  quarter_t chi_b;
  quarter_t write_a;
  logic [LANE_W-1:0] round_constant;
  logic [QUARTER_W-1:0] iota;

  logic [LANE_W-1:0] label_lane;
  logic [LANE_W-1:0] key_lane_a;
  logic [LANE_W-1:0] key_lane_b;
  logic [LANE_W-1:0] message_lane_a;
  logic [LANE_W-1:0] message_lane_b;
  logic [LANE_W-1:0] pad_lane;
  logic [LANE_W-1:0] lane_value_a;
  logic [LANE_W-1:0] lane_value_b;

  // Control state flops
  igp_flop #(
      .WIDTH      (NUM_KS),
      .RESET_VALUE(FSM_IDLE)
  ) u_fsm (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (fsm_nxt),
      .o_q    (fsm_r)
  );

  // Decode the current step
  assign start = fsm_r[KS_IDLE] && i_start;
  assign lane_write = !permuting_r && (fsm_r[KS_CLIENT] ? i_lane_valid :
      (fsm_r[KS_LABEL] || fsm_r[KS_KEY] || fsm_r[KS_MESSAGE] || fsm_r[KS_PAD]));
  assign block_end = lane_write && ((index_r == LAST_RATE_LANE) || fsm_r[KS_PAD]);
  assign squeezed = fsm_r[KS_SQUEEZE] && !permuting_r;
  assign output_mode = output_mode_of(mode_r);
  assign out_end = out_end_of(mode_r);
  assign out_step = squeezed && output_mode && (index_r != out_end);
  assign finish = squeezed && !out_step;
  assign inner_finish = finish && (mode_r == KM_HMAC) && !outer_r;
  assign key_mode = (mode_r == KM_KDF) || (mode_r == KM_DERIVE);
  assign shake = key_mode || (mode_r == KM_XOF);
  assign clear_state = i_clear || start || finish;

  // Select the lane to absorb, public lanes into share A only
  assign label_lane = ROOT_LABEL[LANE_W*label_index_r+:LANE_W];
  assign message_lane_a = message_a_r[LANE_W*index_r[KEY_INDEX_W-1:0]+:LANE_W];
  assign message_lane_b = message_b_r[LANE_W*index_r[KEY_INDEX_W-1:0]+:LANE_W];
  assign key_lane_a = ((index_r <= LAST_KEY_LANE) ?
      key_a_r[LANE_W*index_r[KEY_INDEX_W-1:0]+:LANE_W] : '0) ^ (outer_r ? OPAD_LANE : IPAD_LANE);
  assign key_lane_b = (index_r <= LAST_KEY_LANE) ?
      key_b_r[LANE_W*index_r[KEY_INDEX_W-1:0]+:LANE_W] : '0;
  assign pad_lane = shake ? SHAKE_PAD : SHA3_PAD;

  assign lane_value_a = ({LANE_W{fsm_r[KS_CLIENT]}} & i_lane_a) |
      ({LANE_W{fsm_r[KS_LABEL]}} & label_lane) | ({LANE_W{fsm_r[KS_KEY]}} & key_lane_a) |
      ({LANE_W{fsm_r[KS_MESSAGE]}} & message_lane_a) | ({LANE_W{fsm_r[KS_PAD]}} & pad_lane);
  assign lane_value_b = ({LANE_W{fsm_r[KS_CLIENT]}} & i_lane_b) |
      ({LANE_W{fsm_r[KS_KEY]}} & key_lane_b) | ({LANE_W{fsm_r[KS_MESSAGE]}} & message_lane_b);

  // Decode the round step
  assign linear_step = permuting_r && (step_r == STEP_W'(STEP_LINEAR));
  always_comb begin
    for (int quarter = 0; quarter < QUARTERS; quarter++) begin
      form_select[quarter] = permuting_r && !i_clear &&
          (step_r == STEP_W'(STEP_FIRST_FORM + quarter));
      write_select[quarter] = permuting_r && (step_r == STEP_W'(STEP_FIRST_WRITE + quarter));
    end
  end

  // Gate the random bits outside the forming steps
  assign rand_take = |form_select;
  assign chi_rand  = {CHI_RAND_W{rand_take}} & i_rand;

  // Theta, rho and pi on each share
  igp_keccak_linear u_linear_a (
      .i_state(state_a_r),
      .o_state(linear_a)
  );

  igp_keccak_linear u_linear_b (
      .i_state(state_b_r),
      .o_state(linear_b)
  );

  // Pick the quarter to form and the quarter to write, zero when none
  always_comb begin
    form_a = '0;
    form_b = '0;
    quarter_a = '0;
    quarter_b = '0;
    for (int quarter = 0; quarter < QUARTERS; quarter++) begin
      for (int lane = 0; lane < STATE_LANES; lane++) begin
        form_a[lane] |= {QUARTER_W{form_select[quarter]}} &
            state_a_r[lane][QUARTER_W*quarter+:QUARTER_W];
        form_b[lane] |= {QUARTER_W{form_select[quarter]}} &
            state_b_r[lane][QUARTER_W*quarter+:QUARTER_W];
        quarter_a[lane] |= {QUARTER_W{write_select[quarter]}} &
            state_a_r[lane][QUARTER_W*quarter+:QUARTER_W];
        quarter_b[lane] |= {QUARTER_W{write_select[quarter]}} &
            state_b_r[lane][QUARTER_W*quarter+:QUARTER_W];
      end
    end
  end

  // Chi of the written quarter and cross terms of the next
  igp_keccak_chi u_chi (
      .i_form_a   (form_a),
      .i_form_b   (form_b),
      .i_rand     (chi_rand),
      .o_cross_a  (cross_a_nxt),
      .o_cross_b  (cross_b_nxt),
      .i_quarter_a(quarter_a),
      .i_quarter_b(quarter_b),
      .i_cross_a  (cross_a_r),
      .i_cross_b  (cross_b_r),
      .o_quarter_a(chi_a),
      .o_quarter_b(chi_b)
  );

  // Iota on lane 0 of share A, zero for codes past the last round
  always_comb begin
    round_constant = '0;
    for (int round = 0; round < ROUNDS; round++) begin
      round_constant |= {LANE_W{round_r == ROUND_W'(round)}} & ROUND_CONSTANT[round];
    end
    iota = '0;
    for (int quarter = 0; quarter < QUARTERS; quarter++) begin
      iota |= {QUARTER_W{write_select[quarter]}} & round_constant[QUARTER_W*quarter+:QUARTER_W];
    end
  end

  always_comb begin
    write_a = chi_a;
    write_a[0] = chi_a[0] ^ iota;
  end

  // Write each share: absorb, linear step or chi of one quarter
  always_comb begin
    state_a_nxt = state_a_r;
    state_b_nxt = state_b_r;
    for (int lane = 0; lane < RATE_LANES; lane++) begin
      if (lane_write && (index_r == LANE_INDEX_W'(lane))) begin
        state_a_nxt[lane] = state_a_r[lane] ^ lane_value_a;
        state_b_nxt[lane] = state_b_r[lane] ^ lane_value_b;
      end
    end
    if (lane_write && fsm_r[KS_PAD]) begin
      state_a_nxt[RATE_LANES-1] = state_a_nxt[RATE_LANES-1] ^ PAD_END;
    end
    if (linear_step) begin
      state_a_nxt = linear_a;
      state_b_nxt = linear_b;
    end
    for (int quarter = 0; quarter < QUARTERS; quarter++) begin
      if (write_select[quarter]) begin
        for (int lane = 0; lane < STATE_LANES; lane++) begin
          state_a_nxt[lane][QUARTER_W*quarter+:QUARTER_W] = write_a[lane];
          state_b_nxt[lane][QUARTER_W*quarter+:QUARTER_W] = chi_b[lane];
        end
      end
    end
    if (clear_state) begin
      state_a_nxt = '0;
      state_b_nxt = '0;
    end
  end

  // Count steps and rounds
  always_comb begin
    permuting_nxt = permuting_r;
    round_nxt = round_r;
    step_nxt = step_r;
    if (i_clear) begin
      permuting_nxt = 1'b0;
      round_nxt = '0;
      step_nxt = '0;
    end else if (block_end) begin
      permuting_nxt = 1'b1;
      round_nxt = '0;
      step_nxt = '0;
    end else if (permuting_r) begin
      step_nxt = (step_r == LAST_STEP) ? '0 : step_r + 1'b1;
      if (step_r == LAST_STEP) begin
        permuting_nxt = (round_r != LAST_ROUND);
        round_nxt = (round_r == LAST_ROUND) ? '0 : round_r + 1'b1;
      end
    end
  end

  // Advance the lane positions
  always_comb begin
    index_nxt = index_r;
    label_index_nxt = label_index_r;
    outer_nxt = outer_r;
    mode_nxt = mode_r;
    if (i_clear) begin
      index_nxt = '0;
      label_index_nxt = '0;
      outer_nxt = 1'b0;
      mode_nxt = KM_DIGEST;
    end else if (start) begin
      index_nxt = '0;
      label_index_nxt = '0;
      outer_nxt = 1'b0;
      mode_nxt = i_mode;
    end else begin
      if (lane_write) begin
        index_nxt = block_end ? '0 : index_r + 1'b1;
      end
      if (out_step) begin
        index_nxt = index_r + 1'b1;
      end
      if (finish) begin
        index_nxt = '0;
      end
      if (lane_write && fsm_r[KS_LABEL]) begin
        label_index_nxt = label_index_r + 1'b1;
      end
      if (inner_finish) begin
        outer_nxt = 1'b1;
      end
    end
  end

  // Step through the operation
  always_comb begin
    fsm_nxt = '0;
    if (fsm_r[KS_IDLE]) begin
      if (!i_start) begin
        fsm_nxt[KS_IDLE] = 1'b1;
      end else if (i_mode == KM_HMAC) begin
        fsm_nxt[KS_KEY] = 1'b1;
      end else begin
        fsm_nxt[KS_CLIENT] = 1'b1;
      end
    end
    if (fsm_r[KS_CLIENT]) begin
      if (!(lane_write && i_lane_last)) begin
        fsm_nxt[KS_CLIENT] = 1'b1;
      end else if (mode_r == KM_KDF) begin
        fsm_nxt[KS_LABEL] = 1'b1;
      end else begin
        fsm_nxt[KS_PAD] = 1'b1;
      end
    end
    if (fsm_r[KS_LABEL]) begin
      if (lane_write && (label_index_r == LABEL_INDEX_W'(LABEL_LANES - 1))) begin
        fsm_nxt[KS_PAD] = 1'b1;
      end else begin
        fsm_nxt[KS_LABEL] = 1'b1;
      end
    end
    if (fsm_r[KS_KEY]) begin
      if (lane_write && (index_r == LAST_RATE_LANE)) begin
        fsm_nxt[KS_MESSAGE] = 1'b1;
      end else begin
        fsm_nxt[KS_KEY] = 1'b1;
      end
    end
    if (fsm_r[KS_MESSAGE]) begin
      if (lane_write && (index_r == LAST_KEY_LANE)) begin
        fsm_nxt[KS_PAD] = 1'b1;
      end else begin
        fsm_nxt[KS_MESSAGE] = 1'b1;
      end
    end
    if (fsm_r[KS_PAD]) begin
      if (lane_write) begin
        fsm_nxt[KS_SQUEEZE] = 1'b1;
      end else begin
        fsm_nxt[KS_PAD] = 1'b1;
      end
    end
    if (fsm_r[KS_SQUEEZE]) begin
      if (!finish) begin
        fsm_nxt[KS_SQUEEZE] = 1'b1;
      end else if (inner_finish) begin
        fsm_nxt[KS_KEY] = 1'b1;
      end else begin
        fsm_nxt[KS_IDLE] = 1'b1;
      end
    end
    if (i_clear) begin
      fsm_nxt = FSM_IDLE;
    end
  end

  // Squeeze each share when the last permutation ends
  always_comb begin
    for (int lane = 0; lane < KEY_LANES; lane++) begin
      squeeze_low_a[LANE_W*lane+:LANE_W]  = state_a_r[lane];
      squeeze_low_b[LANE_W*lane+:LANE_W]  = state_b_r[lane];
      squeeze_high_a[LANE_W*lane+:LANE_W] = state_a_r[KEY_LANES+lane];
      squeeze_high_b[LANE_W*lane+:LANE_W] = state_b_r[KEY_LANES+lane];
    end
  end

  // Join the shares for the tag only in the cycle it is taken, so the XOR is quiet
  // for the rest of the operation
  assign tag_load  = finish && (mode_r == KM_HMAC) && outer_r;
  assign tag_low_a = {TAG_W{tag_load}} & squeeze_low_a[TAG_W-1:0];
  assign tag_low_b = {TAG_W{tag_load}} & squeeze_low_b[TAG_W-1:0];

  always_comb begin
    key_a_nxt = key_a_r;
    key_b_nxt = key_b_r;
    message_a_nxt = message_a_r;
    message_b_nxt = message_b_r;
    tag_nxt = tag_r;
    if (i_clear) begin
      key_a_nxt = '0;
      key_b_nxt = '0;
      message_a_nxt = '0;
      message_b_nxt = '0;
      tag_nxt = '0;
    end else if (finish) begin
      if (mode_r == KM_KDF) begin
        key_a_nxt = squeeze_high_a;
        key_b_nxt = squeeze_high_b;
      end
      if ((mode_r == KM_DIGEST) || inner_finish) begin
        message_a_nxt = squeeze_low_a;
        message_b_nxt = squeeze_low_b;
      end
      if (tag_load) begin
        tag_nxt = tag_low_a ^ tag_low_b;
      end
    end
  end

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_a_r <= '0;
      state_b_r <= '0;
      cross_a_r <= '0;
      cross_b_r <= '0;
      round_r <= '0;
      step_r <= '0;
      permuting_r <= 1'b0;
      done_r <= 1'b0;
      key_valid_r <= 1'b0;
      out_select_r <= '0;
      index_r <= '0;
      label_index_r <= '0;
      outer_r <= 1'b0;
      mode_r <= KM_DIGEST;
      key_a_r <= '0;
      key_b_r <= '0;
      message_a_r <= '0;
      message_b_r <= '0;
      tag_r <= '0;
    end else begin
      state_a_r <= state_a_nxt;
      state_b_r <= state_b_nxt;
      cross_a_r <= cross_a_nxt;
      cross_b_r <= cross_b_nxt;
      round_r <= round_nxt;
      step_r <= step_nxt;
      permuting_r <= permuting_nxt;
      done_r <= done_nxt;
      key_valid_r <= key_valid_nxt;
      out_select_r <= out_select_nxt;
      index_r <= index_nxt;
      label_index_r <= label_index_nxt;
      outer_r <= outer_nxt;
      mode_r <= mode_nxt;
      key_a_r <= key_a_nxt;
      key_b_r <= key_b_nxt;
      message_a_r <= message_a_nxt;
      message_b_r <= message_b_nxt;
      tag_r <= tag_nxt;
    end
  end

  // Form done, key valid and the output lane select a cycle ahead from the next state, so
  // that they leave the unit straight from a flop. The dispatcher's step decode behind
  // them takes most of the clock period.
  assign output_mode_nxt = output_mode_of(mode_nxt);
  assign out_end_nxt = out_end_of(mode_nxt);
  assign done_nxt = fsm_nxt[KS_SQUEEZE] && !permuting_nxt &&
      !((mode_nxt == KM_HMAC) && !outer_nxt) && (!output_mode_nxt || (index_nxt == out_end_nxt));
  assign key_valid_nxt = fsm_nxt[KS_SQUEEZE] && !permuting_nxt &&
      ((mode_nxt == KM_KDF) || (mode_nxt == KM_DERIVE));

  always_comb begin
    for (int lane = 0; lane < OUT_LANES; lane++) begin
      out_select_nxt[lane] = fsm_nxt[KS_SQUEEZE] && !permuting_nxt && output_mode_nxt &&
          (index_nxt == LANE_INDEX_W'(lane)) && (index_nxt != out_end_nxt);
    end
  end

  // Gate both shares of the output lane by its select, so no state reaches the port
  // outside a valid cycle
  always_comb begin
    o_out_a = '0;
    o_out_b = '0;
    for (int lane = 0; lane < OUT_LANES; lane++) begin
      o_out_a |= {LANE_W{out_select_r[lane]}} & state_a_r[lane];
      o_out_b |= {LANE_W{out_select_r[lane]}} & state_b_r[lane];
    end
  end

  // Outputs
  assign o_busy = !fsm_r[KS_IDLE];
  assign o_done = done_r;
  assign o_lane_ready = fsm_r[KS_CLIENT] && !permuting_r;
  assign o_key_valid = key_valid_r;
  assign o_key_a = {KEY_W{o_key_valid}} & squeeze_low_a;
  assign o_key_b = {KEY_W{o_key_valid}} & squeeze_low_b;
  assign o_tag = tag_r;
  assign o_out_valid = |out_select_r;
  assign o_fsm_err = !$onehot(fsm_r);

`ifndef SYNTHESIS
  // Plain chi of one quarter, for the share check
  function automatic quarter_t chi_plain(input quarter_t value);
    for (int y = 0; y < COLUMNS; y++) begin
      for (int x = 0; x < COLUMNS; x++) begin
        chi_plain[x+COLUMNS*y] = value[x+COLUMNS*y] ^
            (~value[(x+1)%COLUMNS+COLUMNS*y] & value[(x+2)%COLUMNS+COLUMNS*y]);
      end
    end
  endfunction

  logic write_step;
  logic form_step;
  logic [QUARTER_W-1:0] plain_iota;
  quarter_t chi_expected;

  assign write_step = permuting_r && (step_r >= STEP_W'(STEP_FIRST_WRITE));
  assign form_step = permuting_r && (step_r >= STEP_W'(STEP_FIRST_FORM)) &&
      (step_r < STEP_W'(STEP_FIRST_FORM + QUARTERS));
  always_comb begin
    plain_iota = '0;
    for (int quarter = 0; quarter < QUARTERS; quarter++) begin
      if (step_r == STEP_W'(STEP_FIRST_WRITE + quarter)) begin
        plain_iota = ROUND_CONSTANT[round_r][QUARTER_W*quarter+:QUARTER_W];
      end
    end
    chi_expected = chi_plain(quarter_a ^ quarter_b);
    chi_expected[0] = chi_expected[0] ^ plain_iota;
  end

  // The key bus is quiet outside the key pulse
  a_key_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_key_valid |-> (o_key_a == '0) && (o_key_b == '0));

  // A key comes out only as a derive or KDF ends
  a_key_with_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_key_valid |-> o_done);

  // The registered done and key valid match the state they are formed from
  a_done_formed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (done_r == (finish && !inner_finish)) && (key_valid_r == (finish && key_mode)));

  // Done is a single pulse
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_done |=> !o_done);

  // Starts arrive only while idle
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_start && !i_clear) |-> !o_busy);

  // Lanes are refused during a permutation
  a_ready_idle_round :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) permuting_r |-> !o_lane_ready);

  // The lane position and round step stay in range
  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) index_r <= LAST_RATE_LANE);
  a_step_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r <= LAST_STEP);

  // A permutation always takes the same number of cycles
  a_perm_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_rst_n && !i_clear && block_end |=> permuting_r [* PERM_CYCLES] ##1 !permuting_r);

  // Random bits are taken only in the forming steps 1 to 4
  a_rand_in_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !form_step |-> (chi_rand == '0) && (cross_a_nxt == '0) && (cross_b_nxt == '0));

  // Cross terms are held only in the writing steps 2 to 5
  a_cross_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !write_step |-> (cross_a_r == '0) && (cross_b_r == '0));

  // The shares of every written quarter join to plain chi and iota
  a_chi_shares :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_step |-> ((write_a ^ chi_b) == chi_expected));

  // Clear, start and finish zero both shares and the cross terms
  a_clear_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && clear_state |=> (state_a_r == '0) && (state_b_r == '0) &&
      (cross_a_r == '0) && (cross_b_r == '0));

  // The output select is the decode of the output step and lane position
  a_out_formed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_select_r == ({OUT_LANES{out_step}} & (OUT_LANES'(1) << index_r)));

  // The output port is zero outside its valid cycles
  a_out_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_out_valid |-> (o_out_a == '0) && (o_out_b == '0));

  // Output lanes come only in the output modes, never with a key pulse
  a_out_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_valid |-> output_mode && !o_key_valid && !o_done);

  // The first output lane follows the last permutation at once
  a_out_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_rst_n && output_mode && fsm_r[KS_SQUEEZE] && permuting_r && (round_r == LAST_ROUND) &&
      (step_r == LAST_STEP) |=> out_select_r[0]);

  // Output lanes run without a gap up to done, which comes after the last of them
  a_out_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_rst_n && o_out_valid |=> o_out_valid || o_done);
  a_out_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done && output_mode |-> (index_r == out_end));

  // The output modes load no key, message or tag register
  a_out_no_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && finish && output_mode && !i_clear |=> $stable(
      key_a_r
  ) && $stable(
      key_b_r
  ) && $stable(
      message_a_r
  ) && $stable(
      message_b_r
  ) && $stable(
      tag_r
  ));

  // Clear also zeroes the key, message and tag registers
  a_clear_registers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_clear |=> (key_a_r == '0) && (key_b_r == '0) && (message_a_r == '0) &&
      (message_b_r == '0) && (tag_r == '0));
`endif

endmodule
