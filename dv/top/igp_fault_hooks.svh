// Fault injection hooks of the top-level testbench

  // This block holds every hierarchical name into the design that the testbench
  // uses: the vault and dispatcher state flops, the unit status registers, the
  // decoder pair's registers and ports, the window's decision codes, count and done
  // nets, the encoder's feed index, the wipe flag, the work RAM array, the registers that
  // hold the response, the Keccak unit's mode and lane handshake, the share registers
  // of the masked Keccak path, the keystream state and seeded flag, the vault's lane
  // ports and the clock gate enables of the decoder pair. The fault tests force,
  // deposit or peek through it, and the response wipe peeks are published for every
  // test.
  igp_fault_if fault (.clk(clk));

  localparam int unsigned DISPATCH_CHECK_HOLD = 8;

  assign fault.wipe_busy = u_dut.u_wram.o_wipe_busy;

  // Count the work RAM rows that are not all zero, an unknown bit counting as set
  function automatic int unsigned wram_rows_set();
    int unsigned rows = 0;
    for (int unsigned row = 0; row < WRAM_ROWS; row++)
    if (u_dut.u_wram.u_ram.mem[row] !== '0) rows++;
    return rows;
  endfunction

  // Secret register groups, one bit each in secret_groups_set()
  localparam int unsigned SECRET_PUF = 0;
  localparam int unsigned SECRET_ENROLL = 1;
  localparam int unsigned SECRET_CODEWORD = 2;
  localparam int unsigned SECRET_ENCODER = 3;
  localparam int unsigned SECRET_RM = 4;
  localparam int unsigned SECRET_GMD = 5;
  localparam int unsigned SECRET_RS = 6;
  localparam int unsigned SECRET_RDATA = 7;
  localparam int unsigned SECRET_GROUPS = 8;

  // Set a group's bit while any of its registers is not all zero, an unknown bit
  // counting as set
  function automatic logic [SECRET_GROUPS-1:0] secret_groups_set();
    logic [SECRET_GROUPS-1:0] set;
    logic rm_values;
    set = '0;
    set[SECRET_PUF] = (u_dut.u_puf_seq.raw_r !== '0) || (u_dut.u_puf_seq.wdata_r !== '0) ||
        (u_dut.u_puf_seq.slot_a_r !== '0) || (u_dut.u_puf_seq.slot_b_r !== '0) ||
        (u_dut.u_puf_seq.u_ro.count_r !== '0) || (u_dut.u_puf_seq.u_ro.diff_r !== '0) ||
        (u_dut.u_puf_seq.u_ro.total_r !== '0) || (u_dut.u_puf_seq.u_ro.sum_r !== '0) ||
        (u_dut.u_puf_seq.u_ro.bits_r !== '0) || (u_dut.u_puf_seq.u_ro.ties_r !== '0) ||
        (u_dut.u_puf_seq.u_ro.out_word_r !== '0);
    set[SECRET_ENROLL] = (u_dut.u_enroll.stage_a_r !== '0) || (u_dut.u_enroll.stage_b_r !== '0) ||
        (u_dut.u_enroll.carry_r !== '0) || (u_dut.u_enroll.buffer_r !== '0) ||
        (u_dut.u_enroll.response_r !== '0) || (u_dut.u_enroll.tie_r !== '0) ||
        (u_dut.u_enroll.lane_a_r !== '0) || (u_dut.u_enroll.lane_b_r !== '0);
    set[SECRET_CODEWORD] = (u_dut.u_encoder.u_rs_enc.codeword_r !== '0) ||
        (u_dut.u_encoder.u_binary_enc.codeword_r !== '0);
    set[SECRET_ENCODER] = (u_dut.u_encoder.y_r !== '0) || (u_dut.u_encoder.feed_y_r !== '0) ||
        (u_dut.u_encoder.skid_symbol_r !== '0) || (u_dut.u_encoder.skid_bit_r !== '0) ||
        (u_dut.u_encoder.lane_a_r !== '0) || (u_dut.u_encoder.lane_b_r !== '0);
    rm_values = (u_dut.u_pair.u_rm_a.feed_y_r !== '0) ||
        (u_dut.u_pair.u_rm_a.u_top_two.low_r !== '0) ||
        (u_dut.u_pair.u_rm_a.u_top_two.high_r !== '0) ||
        (u_dut.u_pair.u_rm_a.u_top_two.sym_r !== '0) ||
        (u_dut.u_pair.u_rm_b.feed_y_r !== '0) ||
        (u_dut.u_pair.u_rm_b.u_top_two.low_r !== '0) ||
        (u_dut.u_pair.u_rm_b.u_top_two.high_r !== '0) ||
        (u_dut.u_pair.u_rm_b.u_top_two.sym_r !== '0) || (u_dut.u_pair.feed_y_d_r !== '0);
    for (int unsigned point = 0; point < RM_N; point++) begin
      if ((u_dut.u_pair.u_rm_a.ping_r[point] !== '0) || (u_dut.u_pair.u_rm_a.pong_r[point] !== '0) ||
          (u_dut.u_pair.u_rm_b.ping_r[point] !== '0) || (u_dut.u_pair.u_rm_b.pong_r[point] !== '0)) begin
        rm_values = 1'b1;
      end
    end
    // The shift drops the three flags at the top of each compare stage (feed ready, busy and
    // symbol valid), which are not secret. A cleared stage reads feed ready as one.
    for (int unsigned stage = 0; stage < PAIR_DELAY; stage++) begin
      if ((u_dut.u_pair.rm_out_d_r[stage] << 3) !== '0) rm_values = 1'b1;
    end
    set[SECRET_RM] = rm_values;
    set[SECRET_GMD] = (u_dut.u_pair.u_gmd_a.rx_r !== '0) || (u_dut.u_pair.u_gmd_a.cand_r !== '0) ||
        (u_dut.u_pair.u_gmd_a.chosen_r !== '0) || (u_dut.u_pair.u_gmd_b.rx_r !== '0) ||
        (u_dut.u_pair.u_gmd_b.cand_r !== '0) || (u_dut.u_pair.u_gmd_b.chosen_r !== '0) ||
        (u_dut.u_pair.gmd_out_d_r !== '0);
    set[SECRET_RS] = (u_dut.u_pair.u_gmd_a.u_syndrome.syndrome_r !== '0) ||
        (u_dut.u_pair.u_gmd_a.u_dec.queue_r !== '0) || (u_dut.u_pair.u_gmd_a.u_dec.window_r !== '0) ||
        (u_dut.u_pair.u_gmd_a.u_dec.lambda_r !== '0) || (u_dut.u_pair.u_gmd_a.u_dec.b_r !== '0) ||
        (u_dut.u_pair.u_gmd_a.u_dec.omega_r !== '0) || (u_dut.u_pair.u_gmd_a.u_dec.delta_r !== '0) ||
        (u_dut.u_pair.u_gmd_b.u_syndrome.syndrome_r !== '0) ||
        (u_dut.u_pair.u_gmd_b.u_dec.queue_r !== '0) || (u_dut.u_pair.u_gmd_b.u_dec.window_r !== '0) ||
        (u_dut.u_pair.u_gmd_b.u_dec.lambda_r !== '0) || (u_dut.u_pair.u_gmd_b.u_dec.b_r !== '0) ||
        (u_dut.u_pair.u_gmd_b.u_dec.omega_r !== '0) || (u_dut.u_pair.u_gmd_b.u_dec.delta_r !== '0);
    set[SECRET_RDATA] = (u_dut.u_wram.u_ram.rdata_r !== '0);
    return set;
  endfunction

  // Share groups of the masked Keccak path, one bit each in mask_groups_set()
  localparam int unsigned MASK_STATE = 0;
  localparam int unsigned MASK_CROSS = 1;
  localparam int unsigned MASK_KEY = 2;
  localparam int unsigned MASK_MESSAGE = 3;
  localparam int unsigned MASK_STREAM = 4;
  localparam int unsigned MASK_VAULT = 5;
  localparam int unsigned MASK_GROUPS = 6;

  // Set a group's bit while any of its registers is not all zero, an unknown bit
  // counting as set
  function automatic logic [MASK_GROUPS-1:0] mask_groups_set();
    logic [MASK_GROUPS-1:0] set;
    set = '0;
    set[MASK_STATE] = (u_dut.u_keccak.state_a_r !== '0) || (u_dut.u_keccak.state_b_r !== '0);
    set[MASK_CROSS] = (u_dut.u_keccak.cross_a_r !== '0) || (u_dut.u_keccak.cross_b_r !== '0);
    set[MASK_KEY] = (u_dut.u_keccak.key_a_r !== '0) || (u_dut.u_keccak.key_b_r !== '0);
    set[MASK_MESSAGE] = (u_dut.u_keccak.message_a_r !== '0) ||
        (u_dut.u_keccak.message_b_r !== '0);
    set[MASK_STREAM] = (u_dut.u_keystream.state_r !== '0);
    set[MASK_VAULT] = (u_dut.u_vault.root_key_a_r !== '0) || (u_dut.u_vault.root_key_b_r !== '0) ||
        (u_dut.u_vault.slot_key_a_r !== '0) || (u_dut.u_vault.slot_key_b_r !== '0);
    return set;
  endfunction

  // Tell whether one work RAM row is all zero, an unknown bit counting as set
  function automatic logic wram_row_zero(int unsigned row);
    return u_dut.u_wram.u_ram.mem[row] === '0;
  endfunction

  // Count the rows from SECRET_ROW0 up that are not all zero
  function automatic int unsigned secret_rows_set();
    int unsigned rows = 0;
    for (int unsigned row = SECRET_ROW0; row < WRAM_ROWS; row++) begin
      if (!wram_row_zero(row)) rows++;
    end
    return rows;
  endfunction

  // Tell whether the Keccak unit takes the last response lane of a KDF at the next edge
  function automatic logic kdf_last_lane_taken();
    return (u_dut.u_keccak.i_lane_valid === 1'b1) && (u_dut.u_keccak.o_lane_ready === 1'b1) &&
        (u_dut.u_keccak.i_lane_last === 1'b1) && (u_dut.u_keccak.mode_r === KM_KDF);
  endfunction

  // Publish the response wipe peeks
  always @(negedge clk) begin
    fault.secret_set = secret_groups_set();
    fault.kdf_last_lane = kdf_last_lane_taken();
    fault.keccak_mode = u_dut.u_keccak.mode_r;
    fault.keccak_lane = (u_dut.u_keccak.i_lane_valid === 1'b1) &&
        (u_dut.u_keccak.o_lane_ready === 1'b1);
    fault.raw_word = u_dut.u_puf_seq.raw_r;
    if (fault.secret_watch === 1'b1) fault.secret_rows_set = secret_rows_set();
    fault.mask_set = mask_groups_set();
    fault.keccak_done = u_dut.u_keccak.o_done;
    fault.seed_done = u_dut.u_keystream.o_seed_done;
    fault.vault_lane_a = u_dut.u_vault.o_lane_a;
    fault.vault_lane_b = u_dut.u_vault.o_lane_b;
  end

  // Note a keystream state that changed from one live value to another, and the
  // Keccak unit and generator busy flags of the same cycle
  logic [KS_INSTANCES-1:0][287:0] stream_previous = '0;

  always @(negedge clk) begin
    fault.stream_live = (u_dut.u_keystream.state_r !== '0);
    fault.stream_moved = fault.stream_live && (stream_previous !== '0) &&
        (u_dut.u_keystream.state_r !== stream_previous);
    fault.stream_busy = u_dut.u_keystream.o_busy;
    fault.keccak_busy = u_dut.u_keccak.o_busy;
    stream_previous = u_dut.u_keystream.state_r;
    if (u_dut.u_keystream.o_seed_done === 1'b1) begin
      fault.seed_state = u_dut.u_keystream.state_r;
      fault.seed_dones++;
    end
  end

  // Note the pair's trial pass flags of both levels at its level-1 done and at its
  // GMD done, and the work RAM rows in the cycle of every GMD start
  always @(negedge clk) begin
    fault.level_done = u_dut.u_pair.o_level_done;
    if (u_dut.u_pair.o_level_done === 1'b1) begin
      fault.level1_pass = u_dut.u_pair.o_trial_pass;
      fault.level_dones++;
    end
    if (u_dut.u_pair.o_gmd_done === 1'b1) begin
      fault.trial_pass = u_dut.u_pair.o_trial_pass;
      fault.gmd_fail = u_dut.u_pair.o_gmd_fail;
      fault.gmd_dones++;
    end
    if (u_dut.gmd_start === 1'b1) begin
      for (int unsigned row = 0; row < SPEC_WRAM_ROWS; row++)
        fault.rows_at_start[row] = u_dut.u_wram.u_ram.mem[row];
      fault.gmd_starts++;
    end
  end

  // Force one state register for one cycle, falling edge to falling edge. The
  // dispatcher checks its own two copies every cycle, so that assertion is held
  // off for a few cycles around a forced dispatcher fault. Verilator ignores the
  // scope of $assertoff and holds off every assertion for those cycles.
  task automatic force_state(int unsigned action);
    case (action)
      igp_top_test::FAULT_VAULT_STATE: force u_dut.u_vault.u_fsm_a.state_r = '0;
      igp_top_test::FAULT_VAULT_COPY: force u_dut.u_vault.u_fsm_b.state_r = 2;
      igp_top_test::FAULT_DISPATCH_COPY: begin
        $assertoff(0, u_dut.u_regs.u_dispatch.a_state_onehot);
        force u_dut.u_regs.u_dispatch.u_state_copy.state_r = 2;
      end
      default: $fatal(1, "unknown fault action %0d", action);
    endcase
    fault.fault_cycle = ctl.cycle;
    @(negedge clk);
    case (action)
      igp_top_test::FAULT_VAULT_STATE: release u_dut.u_vault.u_fsm_a.state_r;
      igp_top_test::FAULT_VAULT_COPY: release u_dut.u_vault.u_fsm_b.state_r;
      igp_top_test::FAULT_DISPATCH_COPY: begin
        release u_dut.u_regs.u_dispatch.u_state_copy.state_r;
        fork
          begin
            repeat (DISPATCH_CHECK_HOLD) @(negedge clk);
            $asserton(0, u_dut.u_regs.u_dispatch.a_state_onehot);
          end
        join_none
      end
      default: ;
    endcase
  endtask

  // Force a unit status register to the code in status_code, or release both. The
  // force holds until the release, and the register keeps the code after it until
  // reset. The dispatcher asserts that every unit status is in its set, so those two
  // assertions are held off from the force until the test turns them on after the
  // reset.
  logic [3:0] status_code;
  bit checks_held = 1'b0;

  task automatic hold_status_checks();
    $assertoff(0, u_dut.u_regs.u_dispatch.a_puf_status_known);
    $assertoff(0, u_dut.u_regs.u_dispatch.a_hlp_status_known);
    checks_held = 1'b1;
  endtask
  bit trials_held = 1'b0;
  bit done_checks_held = 1'b0;

  task automatic force_status(int unsigned action);
    case (action)
      igp_top_test::FAULT_STATUS_FORCE: begin
        hold_status_checks();
        status_code = fault.status_code;
        if (fault.status_unit == igp_top_test::UNIT_PUF)
          force u_dut.u_puf_seq.u_status.state_r = status_code;
        else force u_dut.u_helper.u_status.state_r = status_code;
      end
      igp_top_test::FAULT_STATUS_RELEASE: begin
        release u_dut.u_puf_seq.u_status.state_r;
        release u_dut.u_helper.u_status.state_r;
      end
      default: $fatal(1, "unknown unit status action %0d", action);
    endcase
    fault.fault_cycle = ctl.cycle;
  endtask

  // Serve the requests of the test
  always @(negedge clk) begin
    if (fault.served != fault.requests) begin
      if (fault.action == igp_top_test::FAULT_COUNT_ROWS) fault.rows_set = wram_rows_set();
      else if (fault.action >= igp_top_test::FAULT_PAIR_FLIP) arm_fault(fault.action);
      else if (fault.action >= igp_top_test::FAULT_STATUS_FORCE) force_status(fault.action);
      else force_state(fault.action);
      fault.served = fault.requests;
    end
  end

  // Count the rows left set in the first cycle after every wipe
  logic wipe_before = 1'b0;
  always @(negedge clk) begin
    if (wipe_before === 1'b1 && fault.wipe_busy === 1'b0) begin
      fault.rows_after_wipe = wram_rows_set();
      fault.wipe_end_cycle  = ctl.cycle;
      fault.wipes++;
    end
    wipe_before = fault.wipe_busy;
  end

  // Decoder pair, window and unit status faults

  // Turn the mask TOP_BIT into the highest bit of a compare stage, so the test needs
  // no stage width
  function automatic logic [63:0] stage_mask(logic [31:0] mask, int unsigned width);
    if (mask == igp_top_test::TOP_BIT) return 64'h1 << (width - 1);
    return 64'(mask);
  endfunction

  // Flip bits of one pair register. A flip of a decoded word hits symbol fault.symbol,
  // the highest symbol not read yet in copy A and the lowest in copy B.
  task automatic flip_pair(int unsigned target, logic [31:0] mask);
    case (target)
      igp_top_test::TARGET_CHOSEN_A:
        u_dut.u_pair.u_gmd_a.chosen_r[fault.symbol] =
            u_dut.u_pair.u_gmd_a.chosen_r[fault.symbol] ^ mask[7:0];
      igp_top_test::TARGET_CHOSEN_B:
        u_dut.u_pair.u_gmd_b.chosen_r[fault.symbol] =
            u_dut.u_pair.u_gmd_b.chosen_r[fault.symbol] ^ mask[7:0];
      igp_top_test::TARGET_PASS_B:
        u_dut.u_pair.u_gmd_b.pass_r = u_dut.u_pair.u_gmd_b.pass_r ^ mask;
      igp_top_test::TARGET_FAIL_B:
        u_dut.u_pair.u_gmd_b.fail_r = u_dut.u_pair.u_gmd_b.fail_r ^ mask;
      igp_top_test::TARGET_RX_B: u_dut.u_pair.u_gmd_b.rx_r = u_dut.u_pair.u_gmd_b.rx_r ^ mask;
      igp_top_test::TARGET_COUNT_A:
        u_dut.u_pair.u_check_a.count_r = u_dut.u_pair.u_check_a.count_r ^ mask;
      igp_top_test::TARGET_COUNT_B:
        u_dut.u_pair.u_check_b.count_r = u_dut.u_pair.u_check_b.count_r ^ mask;
      igp_top_test::TARGET_GMD_OUT_FIRST:
        u_dut.u_pair.gmd_out_d_r[0] = u_dut.u_pair.gmd_out_d_r[0] ^ mask;
      igp_top_test::TARGET_GMD_OUT_LAST:
        u_dut.u_pair.gmd_out_d_r[PAIR_DELAY - 1] = u_dut.u_pair.gmd_out_d_r[PAIR_DELAY - 1] ^
            stage_mask(mask, $bits(u_dut.u_pair.gmd_out_d_r[PAIR_DELAY - 1]));
      igp_top_test::TARGET_RM_OUT_FIRST:
        u_dut.u_pair.rm_out_d_r[0] = u_dut.u_pair.rm_out_d_r[0] ^ mask;
      igp_top_test::TARGET_RM_OUT_LAST:
        u_dut.u_pair.rm_out_d_r[PAIR_DELAY - 1] = u_dut.u_pair.rm_out_d_r[PAIR_DELAY - 1] ^
            stage_mask(mask, $bits(u_dut.u_pair.rm_out_d_r[PAIR_DELAY - 1]));
      igp_top_test::TARGET_FLAG:
        u_dut.u_pair.u_flag.state_r = u_dut.u_pair.u_flag.state_r ^ mask[1:0];
      default: $fatal(1, "unknown pair target %0d", target);
    endcase
    fault.fault_cycle = ctl.cycle;
  endtask

  // Force one done net of the window to a level, or release it
  task automatic force_done(int unsigned net, logic level);
    case (net)
      igp_top_test::DONE_ENC: begin
        if (level) force u_dut.enc_done = 1'b1;
        else force u_dut.enc_done = 1'b0;
      end
      igp_top_test::DONE_GMD: begin
        if (level) force u_dut.gmd_done = 1'b1;
        else force u_dut.gmd_done = 1'b0;
      end
      igp_top_test::DONE_HLP: begin
        if (level) force u_dut.hlp_done = 1'b1;
        else force u_dut.hlp_done = 1'b0;
      end
      igp_top_test::DONE_KC: begin
        if (level) force u_dut.kc_done = 1'b1;
        else force u_dut.kc_done = 1'b0;
      end
      igp_top_test::DONE_PASS: begin
        if (level) force u_dut.pass_done = 1'b1;
        else force u_dut.pass_done = 1'b0;
      end
      igp_top_test::DONE_LEVEL: begin
        if (level) force u_dut.level_done = 1'b1;
        else force u_dut.level_done = 1'b0;
      end
      default: $fatal(1, "unknown done net %0d", net);
    endcase
  endtask

  task automatic release_done();
    release u_dut.enc_done;
    release u_dut.gmd_done;
    release u_dut.hlp_done;
    release u_dut.kc_done;
    release u_dut.pass_done;
    release u_dut.level_done;
  endtask

  function automatic logic done_level(int unsigned net);
    case (net)
      igp_top_test::DONE_ENC: return u_dut.enc_done === 1'b1;
      igp_top_test::DONE_GMD: return u_dut.gmd_done === 1'b1;
      igp_top_test::DONE_HLP: return u_dut.hlp_done === 1'b1;
      igp_top_test::DONE_KC: return u_dut.kc_done === 1'b1;
      igp_top_test::DONE_PASS: return u_dut.pass_done === 1'b1;
      igp_top_test::DONE_LEVEL: return u_dut.level_done === 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Force one decision code of the window to a value that is neither good nor bad
  task automatic force_code(int unsigned code, logic [1:0] value);
    if (value == 2'b00) begin
      case (code)
        igp_top_test::CODE_MATCH: force u_dut.u_helper.u_match.state_r = 2'b00;
        igp_top_test::CODE_FAULT:
          force u_dut.u_regs.u_dispatch.u_seq.u_window.u_fault_code.state_r = 2'b00;
        igp_top_test::CODE_SCHEDULE:
          force u_dut.u_regs.u_dispatch.u_seq.u_window.u_schedule_code.state_r = 2'b00;
        default: $fatal(1, "unknown decision code %0d", code);
      endcase
    end else begin
      case (code)
        igp_top_test::CODE_MATCH: force u_dut.u_helper.u_match.state_r = 2'b11;
        igp_top_test::CODE_FAULT:
          force u_dut.u_regs.u_dispatch.u_seq.u_window.u_fault_code.state_r = 2'b11;
        igp_top_test::CODE_SCHEDULE:
          force u_dut.u_regs.u_dispatch.u_seq.u_window.u_schedule_code.state_r = 2'b11;
        default: $fatal(1, "unknown decision code %0d", code);
      endcase
    end
    fault.fault_cycle = ctl.cycle;
  endtask

  task automatic release_codes();
    release u_dut.u_helper.u_match.state_r;
    release u_dut.u_regs.u_dispatch.u_seq.u_window.u_fault_code.state_r;
    release u_dut.u_regs.u_dispatch.u_seq.u_window.u_schedule_code.state_r;
  endtask

  // Flip bits of a unit status register
  task automatic flip_status(int unsigned unit, logic [3:0] mask);
    if (unit == igp_top_test::UNIT_PUF)
      u_dut.u_puf_seq.u_status.state_r = u_dut.u_puf_seq.u_status.state_r ^ mask;
    else u_dut.u_helper.u_status.state_r = u_dut.u_helper.u_status.state_r ^ mask;
    fault.fault_cycle = ctl.cycle;
  endtask

  // Flip bits of the window count, noting the count it held. The flip moves the
  // window's end, which the dispatcher's check of the end count flags, and can bring
  // the rebuild's scheduled clear before its candidate reads end or a second time.
  // Both checks stay off until the test turns them on after the reset.
  bit count_checks_held = 1'b0;

  task automatic flip_window_count(logic [31:0] mask);
    $assertoff(0, u_dut.u_regs.u_dispatch.u_seq.a_window_left_at_end);
    $assertoff(0, u_dut.a_clear_after_reads);
    count_checks_held = 1'b1;
    fault.seen = int'(u_dut.u_regs.u_dispatch.u_seq.u_window.u_count.state_r);
    u_dut.u_regs.u_dispatch.u_seq.u_window.u_count.state_r =
        u_dut.u_regs.u_dispatch.u_seq.u_window.u_count.state_r ^ mask;
    fault.fault_cycle = ctl.cycle;
  endtask

  // State of the armed fault
  int unsigned armed_action = 0;
  int unsigned trigger_count = 0;
  bit window_open = 1'b0;
  logic [RS_N-1:0] symbols_read = '0;
  bit symbol_pending = 1'b0;
  bit done_forced = 1'b0;
  int unsigned done_release = 0;
  int unsigned done_late = 0;
  bit codes_forced = 1'b0;

  // Deposit a zero keystream state, drop the seeded flag, or both, as the bits of
  // target say. A deposit that changes the generator trips the top level's keystream
  // assertions by design, so they stay off from the cycle before it until the test
  // turns them on after the reset. $assertoff does not stop an attempt already under
  // way, which is why the hold comes a cycle early. A cleared generator holds none off.
  bit stream_busy_pending = 1'b0;
  bit stream_checks_held = 1'b0;
  bit stream_now_pending = 1'b0;
  int unsigned stream_now_cycle = 0;

  task automatic hold_stream_checks();
    if (u_dut.u_keystream.state_r === '0 && u_dut.u_keystream.seeded_r === '0) return;
    $assertoff(0, u_dut.a_busy_steps);
    $assertoff(0, u_dut.a_lane_while_stepping);
    $assertoff(0, u_dut.a_kc_start_seeded);
    $assertoff(0, u_dut.a_keystream_frozen);
    stream_checks_held = 1'b1;
  endtask

  task automatic deposit_stream(int unsigned target);
    fault.deposit_live = (u_dut.u_keystream.state_r !== '0);
    fault.deposit_seeded = (u_dut.u_keystream.seeded_r !== '0);
    fault.deposit_busy = (u_dut.u_keccak.o_busy === 1'b1);
    fault.deposit_mode = u_dut.u_keccak.mode_r;
    if (target & igp_top_test::STREAM_ZERO) u_dut.u_keystream.state_r = '0;
    if (target & igp_top_test::STREAM_UNSEEDED) u_dut.u_keystream.seeded_r = '0;
    fault.fault_cycle = ctl.cycle;
    fault.first_busy = 0;
    stream_busy_pending = 1'b1;
    fault.fired = 1'b1;
  endtask

  // Arm a fault, flip at once, or disarm and release every force. A flipped status
  // register keeps its code until reset, so the dispatcher's assertions stay off
  // until the test turns them on after the reset.
  task automatic arm_fault(int unsigned action);
    if (action == igp_top_test::FAULT_DISARM) begin
      fault.armed = 1'b0;
      symbol_pending = 1'b0;
      done_late = 0;
      if (done_forced) release_done();
      done_forced = 1'b0;
      if (codes_forced) release_codes();
      codes_forced = 1'b0;
      return;
    end
    if (action == igp_top_test::FAULT_CHECKS_ON) begin
      if (checks_held) begin
        $asserton(0, u_dut.u_regs.u_dispatch.a_puf_status_known);
        $asserton(0, u_dut.u_regs.u_dispatch.a_hlp_status_known);
      end
      if (trials_held) begin
        $asserton(0, u_dut.u_pair.u_gmd_a.a_no_symbol_in_trials);
        $asserton(0, u_dut.u_pair.u_gmd_b.a_no_symbol_in_trials);
      end
      if (done_checks_held) begin
        $asserton(0, u_dut.a_gmd_clock_at_done);
        $asserton(0, u_dut.a_gmd_clock_at_read);
        $asserton(0, u_dut.a_pass_after_last);
        $asserton(0, u_dut.a_clear_after_reads);
        $asserton(0, u_dut.u_wram.g_client_check[3].a_req_held);
      end
      if (count_checks_held) begin
        $asserton(0, u_dut.u_regs.u_dispatch.u_seq.a_window_left_at_end);
        $asserton(0, u_dut.a_clear_after_reads);
      end
      if (level_checks_held) begin
        $asserton(0, u_dut.u_pair);
        $asserton(0, u_dut.u_encoder);
        $asserton(1, u_dut);
      end
      level_checks_held = 1'b0;
      if (stream_checks_held) begin
        $asserton(0, u_dut.a_busy_steps);
        $asserton(0, u_dut.a_lane_while_stepping);
        $asserton(0, u_dut.a_kc_start_seeded);
        $asserton(0, u_dut.a_keystream_frozen);
      end
      checks_held = 1'b0;
      trials_held = 1'b0;
      done_checks_held = 1'b0;
      count_checks_held = 1'b0;
      stream_checks_held = 1'b0;
      return;
    end
    if (action == igp_top_test::FAULT_STREAM_NOW) begin
      fault.fired = 1'b0;
      hold_stream_checks();
      stream_now_pending = 1'b1;
      stream_now_cycle = ctl.cycle;
      return;
    end
    if (action == igp_top_test::FAULT_COUNT_FLIP) begin
      flip_window_count(fault.mask);
      fault.fired = 1'b1;
      return;
    end
    armed_action = action;
    trigger_count = 0;
    window_open = 1'b0;
    symbols_read = '0;
    fault.fired = 1'b0;
    if (action == igp_top_test::FAULT_STREAM_ARM && fault.trigger_at <= 1) hold_stream_checks();
    if (action == igp_top_test::FAULT_PAIR_FLIP &&
        fault.trigger == igp_top_test::TRIGGER_NOW) begin
      flip_pair(fault.target, fault.mask);
      fault.fired = 1'b1;
    end else begin
      fault.armed = 1'b1;
    end
  endtask

  // Fire the armed fault when its trigger comes
  task automatic serve_armed();
    case (armed_action)
      igp_top_test::FAULT_PAIR_FLIP: begin
        if (u_dut.cand_read === 1'b1) symbols_read[u_dut.cand_index] = 1'b1;
        if ((fault.trigger == igp_top_test::TRIGGER_FEED && u_dut.feed_valid === 1'b1 &&
             u_dut.feed_ready === 1'b1) ||
            (fault.trigger == igp_top_test::TRIGGER_READ && u_dut.cand_read === 1'b1))
          trigger_count++;
        if (trigger_count == fault.trigger_at) begin
          fault.armed = 1'b0;
          if (fault.target == igp_top_test::TARGET_SYMBOL) begin
            symbol_pending = 1'b1;
          end else begin
            if (fault.target == igp_top_test::TARGET_CHOSEN_B) begin
              fault.symbol = 0;
              while (fault.symbol < RS_N - 1 && symbols_read[fault.symbol]) fault.symbol++;
            end else begin
              fault.symbol = RS_N - 1;
              while (fault.symbol > 0 && symbols_read[fault.symbol]) fault.symbol--;
            end
            flip_pair(fault.target, fault.mask);
            fault.fired = 1'b1;
          end
        end
      end

      // Done pulses count from the cycle after the GMD start. The check of the pass
      // pulse starts its attempt at the last level-1 transfer, a cycle before the
      // pulse, so for that net the hold starts with the window.
      igp_top_test::FAULT_DONE_ARM: begin
        if (!window_open) begin
          window_open = u_dut.gmd_start === 1'b1;
          if (window_open && fault.target == igp_top_test::DONE_PASS) hold_done_checks();
        end else if (done_level(fault.target)) begin
          trigger_count++;
          if (trigger_count == fault.trigger_at) begin
            hold_done_checks();
            force_done(fault.target, 1'b0);
            done_forced = 1'b1;
            done_release = ctl.cycle + 1;
            if (fault.mask != 0) done_late = ctl.cycle + fault.mask;
            fault.fault_cycle = ctl.cycle;
            fault.armed = 1'b0;
            fault.fired = 1'b1;
          end
        end
      end

      // Codes are forced from the second Keccak done, which ends the KDF
      igp_top_test::FAULT_CODE_ARM: begin
        if (!window_open) begin
          window_open = u_dut.gmd_start === 1'b1;
        end else if (u_dut.kc_done === 1'b1) begin
          trigger_count++;
          if (trigger_count == 2) begin
            force_code(fault.target, fault.mask[1:0]);
            codes_forced = 1'b1;
            fault.armed = 1'b0;
            fault.fired = 1'b1;
          end
        end
      end

      // Status registers flip in the done cycle that hands them over
      igp_top_test::FAULT_STATUS_FLIP: begin
        if ((fault.status_unit == igp_top_test::UNIT_PUF && u_dut.u_puf_seq.o_done === 1'b1) ||
            (fault.status_unit == igp_top_test::UNIT_HELPER && u_dut.hlp_done === 1'b1)) begin
          trigger_count++;
          if (trigger_count == fault.trigger_at) begin
            hold_status_checks();
            flip_status(fault.status_unit, fault.mask[3:0]);
            fault.armed = 1'b0;
            fault.fired = 1'b1;
          end
        end
      end

      // Trials end with copy A's RS decoder done in the run state
      igp_top_test::FAULT_TRIAL_ARM: begin
        if (u_dut.u_pair.u_gmd_a.state_q[u_dut.u_pair.u_gmd_a.ST_RUN] === 1'b1 &&
            u_dut.u_pair.u_gmd_a.dec_done === 1'b1) begin
          trigger_count++;
          if (trigger_count == fault.trigger_at) begin
            fault.seen = int'(u_dut.u_pair.u_gmd_a.trial_r);
            fault.fault_cycle = ctl.cycle;
            fault.armed = 1'b0;
            fault.fired = 1'b1;
          end
        end
      end
      // Keystream deposits count the Keccak unit's busy cycles from the arming, in one
      // mode or in any
      igp_top_test::FAULT_STREAM_ARM: begin
        if (u_dut.u_keccak.o_busy === 1'b1 &&
            (fault.stream_any || u_dut.u_keccak.mode_r === fault.stream_mode)) begin
          trigger_count++;
          if (trigger_count + 1 == fault.trigger_at) hold_stream_checks();
          if (trigger_count == fault.trigger_at) begin
            deposit_stream(fault.target);
            fault.armed = 1'b0;
          end
        end
      end
      default: $fatal(1, "unknown armed fault %0d", armed_action);
    endcase
  endtask

  // A stopped or delayed done leaves the window to its count. A delayed GMD done
  // then comes with the decoder clocks stopped, the clean step can clear the helper
  // while its work RAM request waits, a forced pass pulse no longer follows the last
  // level-1 transfer, and a late level-1 or GMD done lets the scheduled clear cut off
  // the rebuild's candidate reads. These assertions stay off until the reset. The
  // response clear bound stays checked, because the rebuild's scheduled count
  // clears the response when its done is lost.
  task automatic hold_done_checks();
    $assertoff(0, u_dut.a_gmd_clock_at_done);
    $assertoff(0, u_dut.a_gmd_clock_at_read);
    $assertoff(0, u_dut.a_pass_after_last);
    $assertoff(0, u_dut.a_clear_after_reads);
    $assertoff(0, u_dut.u_wram.g_client_check[3].a_req_held);
    done_checks_held = 1'b1;
  endtask

  // A block index moved across the pass boundary, or within level 2, gives the RM
  // decoders a block of the wrong level, which assertions of the pair, the encoder
  // and the top level flag. Their names are not published, so every assertion in
  // those scopes stays off until the test turns them on after the reset.
  bit level_checks_held = 1'b0;

  task automatic hold_level_checks();
    $assertoff(0, u_dut.u_pair);
    $assertoff(0, u_dut.u_encoder);
    $assertoff(1, u_dut);
    level_checks_held = 1'b1;
  endtask

  // Serve the armed fault and its follow-ups, then publish what the design sees.
  // A feed fault sets the index of the block offered after the transfer, in the
  // encoder's feed register, to the index before it (a repeated transfer) or after it
  // (a skipped one). A repeated block reaches the GMD sequencers during their trials,
  // so their check on that stays off until the reset.
  always @(negedge clk) begin
    if (symbol_pending && u_dut.feed_valid === 1'b1) begin
      $assertoff(0, u_dut.u_pair.u_gmd_a.a_no_symbol_in_trials);
      $assertoff(0, u_dut.u_pair.u_gmd_b.a_no_symbol_in_trials);
      trials_held = 1'b1;
      if (fault.trigger_at >= RS_N - 1) hold_level_checks();
      fault.seen = u_dut.u_encoder.feed_index_r;
      u_dut.u_encoder.feed_index_r = fault.trigger_at - 1 + fault.mask;
      fault.fault_cycle = ctl.cycle;
      symbol_pending = 1'b0;
      fault.fired = 1'b1;
    end
    if (done_forced && ctl.cycle >= done_release) begin
      release_done();
      done_forced = 1'b0;
    end
    if (done_late != 0 && ctl.cycle == done_late) begin
      force_done(fault.target, 1'b1);
      done_forced = 1'b1;
      done_release = ctl.cycle + 1;
      done_late = 0;
    end
    if (fault.armed) serve_armed();
    if (stream_now_pending && ctl.cycle > stream_now_cycle) begin
      deposit_stream(fault.target);
      stream_now_pending = 1'b0;
    end
    if (stream_busy_pending && u_dut.u_keccak.o_busy === 1'b1) begin
      fault.first_busy = ctl.cycle;
      stream_busy_pending = 1'b0;
    end

    fault.enc_done = u_dut.enc_done;
    fault.gmd_done = u_dut.gmd_done;
    fault.hlp_done = u_dut.hlp_done;
    fault.kc_done = u_dut.kc_done;
    fault.pass_done = u_dut.pass_done;
    fault.window_level_done = u_dut.level_done;
    fault.feed_transfer = (u_dut.feed_valid === 1'b1) && (u_dut.feed_ready === 1'b1);
    if (fault.feed_transfer) fault.feed_index = u_dut.u_pair.i_feed_index;
    fault.gmd_start = u_dut.gmd_start;
    fault.cand_read = u_dut.cand_read;
    fault.datapath_clear = u_dut.datapath_clear;
    fault.flag_state = u_dut.u_pair.u_flag.state_r;
  end

  // Decoder clocks in idle

  // Check the RM and GMD gate enables from IDLE_CLOCK_SETTLE cycles after the result
  // push of every command that started the GMD sequencer until the next command is
  // written or popped, or a zeroize, reset or fault request comes. The settle time
  // covers the post step's clear in the cycle after the push, the PAIR_DELAY cycles
  // for which the pair holds a clock request after its last use, and one cycle for
  // the gate latch.
  localparam int unsigned IDLE_CLOCK_SETTLE = 1 + PAIR_DELAY + 1;

  bit clock_decode = 1'b0;
  int unsigned clock_rm_high = 0;
  int unsigned clock_gmd_high = 0;
  bit clock_armed = 1'b0;
  int unsigned clock_result = 0;
  int unsigned clock_requests = 0;
  int unsigned clock_cycles = 0;
  int unsigned clock_rm_open = 0;
  int unsigned clock_gmd_open = 0;
  int unsigned clock_first_open = 0;

  // Close an open idle stretch and check it
  task automatic close_idle_clocks(string reason);
    string what;
    clock_armed = 1'b0;
    fault.clock_stretches++;
    fault.clock_checked += clock_cycles;
    what = $sformatf("idle clocks after the result of cycle %0d", clock_result);
    $display("[%0d] %s: %0d cycles checked up to the %s", ctl.cycle, what, clock_cycles, reason);
    if (clock_rm_open != 0 || clock_gmd_open != 0)
      $display("[%0d] %s: first enabled gate in cycle %0d, %0d cycles after the result",
               ctl.cycle, what, clock_first_open, clock_first_open - clock_result);
    igp_check::equal({what, ": cycles with the RM gate enabled"}, clock_rm_open, 0);
    igp_check::equal({what, ": cycles with the GMD gate enabled"}, clock_gmd_open, 0);
  endtask

  always @(negedge clk) begin
    if (fault.clock_watch !== 1'b1) begin
      if (clock_armed) close_idle_clocks("end of the watch");
    end else if (ctl.rst_n !== 1'b1 || u_dut.zeroize_active === 1'b1) begin
      if (clock_armed) close_idle_clocks("reset or zeroize");
      clock_decode = 1'b0;
      clock_rm_high = 0;
      clock_gmd_high = 0;
    end else begin
      logic rm_enable;
      logic gmd_enable;
      rm_enable = u_dut.cg_en[CG_RM];
      gmd_enable = u_dut.cg_en[CG_GMD];

      // End the stretch, or check one idle cycle
      if (clock_armed) begin
        if (apb.psel === 1'b1 && apb.pwrite === 1'b1 &&
            (apb.paddr === REG_CMD || apb.paddr === REG_ZEROIZE))
          close_idle_clocks("next command write");
        else if (u_dut.u_regs.cmd_pop === 1'b1) close_idle_clocks("next command pop");
        else if (fault.requests != clock_requests) close_idle_clocks("next fault request");
        else if (ctl.cycle >= clock_result + IDLE_CLOCK_SETTLE) begin
          if ((rm_enable !== 1'b0 || gmd_enable !== 1'b0) && clock_rm_open == 0 &&
              clock_gmd_open == 0)
            clock_first_open = ctl.cycle;
          if (rm_enable !== 1'b0) clock_rm_open++;
          if (gmd_enable !== 1'b0) clock_gmd_open++;
          clock_cycles++;
        end
      end

      // Follow the decode, counting the enables that no clear raised
      if (u_dut.gmd_start === 1'b1) clock_decode = 1'b1;
      if (u_dut.datapath_clear !== 1'b1) begin
        if (rm_enable === 1'b1) clock_rm_high++;
        if (gmd_enable === 1'b1) clock_gmd_high++;
      end
      if (u_dut.u_regs.res_push === 1'b1) begin
        if (clock_decode) begin
          if (clock_armed) close_idle_clocks("next result");
          fault.clock_decodes++;
          igp_check::require($sformatf("result of cycle %0d: RM gate never enabled in its decode",
                                       ctl.cycle), clock_rm_high != 0);
          igp_check::require($sformatf("result of cycle %0d: GMD gate never enabled in its decode",
                                       ctl.cycle), clock_gmd_high != 0);
          clock_armed = 1'b1;
          clock_result = ctl.cycle;
          clock_requests = fault.requests;
          clock_cycles = 0;
          clock_rm_open = 0;
          clock_gmd_open = 0;
        end
        clock_decode = 1'b0;
        clock_rm_high = 0;
        clock_gmd_high = 0;
      end
    end
  end

  // Public-key engine
  `include "igp_attest_hooks.svh"
