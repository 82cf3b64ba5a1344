// Fault injection hooks of the top-level testbench

  // This block holds every hierarchical name into the design that the testbench
  // uses: the vault and dispatcher state flops, the unit status nets, the wipe flag,
  // the work RAM array, the registers that hold the response and the Keccak unit's
  // mode and lane handshake. The fault tests force or peek through it, and the
  // response wipe peeks are published for every test.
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
        (u_dut.u_enroll.response_r !== '0) || (u_dut.u_enroll.tie_r !== '0);
    set[SECRET_CODEWORD] = (u_dut.u_encoder.u_rs_enc.codeword_r !== '0);
    set[SECRET_ENCODER] = (u_dut.u_encoder.y_r !== '0) || (u_dut.u_encoder.cand_r !== '0) ||
        (u_dut.u_encoder.lane_mem_r !== '0);
    rm_values = (u_dut.u_rm_dec.feed_y_r !== '0) || (u_dut.u_rm_dec.u_top_two.low_r !== '0) ||
        (u_dut.u_rm_dec.u_top_two.high_r !== '0) || (u_dut.u_rm_dec.u_top_two.sym_r !== '0);
    for (int unsigned point = 0; point < RM_N; point++) begin
      if ((u_dut.u_rm_dec.ping_r[point] !== '0) || (u_dut.u_rm_dec.pong_r[point] !== '0)) begin
        rm_values = 1'b1;
      end
    end
    set[SECRET_RM] = rm_values;
    set[SECRET_GMD] = (u_dut.u_gmd.rx_r !== '0) || (u_dut.u_gmd.cand_r !== '0) ||
        (u_dut.u_gmd.chosen_r !== '0);
    set[SECRET_RS] = (u_dut.u_gmd.u_syndrome.syndrome_r !== '0) ||
        (u_dut.u_gmd.u_dec.queue_r !== '0) || (u_dut.u_gmd.u_dec.window_r !== '0) ||
        (u_dut.u_gmd.u_dec.lambda_r !== '0) || (u_dut.u_gmd.u_dec.b_r !== '0) ||
        (u_dut.u_gmd.u_dec.omega_r !== '0) || (u_dut.u_gmd.u_dec.delta_r !== '0);
    set[SECRET_RDATA] = (u_dut.u_wram.u_ram.rdata_r !== '0);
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
  end

  // Note the first passing trial of copy A of the GMD sequencer
  always @(negedge clk) begin
    if (u_dut.u_gmd.state_q[u_dut.u_gmd.ST_RUN] === 1'b1 && u_dut.u_gmd.dec_done === 1'b1 &&
        u_dut.u_gmd.dec_pass === 1'b1 && u_dut.u_gmd.pass_r === '0)
      fault.first_trial = int'(u_dut.u_gmd.trial_r);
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

  // Force a unit status net to a code outside the unit status set, or release both.
  // The force holds until the release. The dispatcher asserts that every unit status
  // is in its set, so its assertions are held off while a force holds.
  task automatic force_status(int unsigned action);
    if (action != igp_top_test::FAULT_STATUS_RELEASE) $assertoff(0, u_dut.u_regs.u_dispatch);
    case (action)
      igp_top_test::FAULT_PUF_STATUS + 5: force u_dut.puf_status = unit_status_e'(3'd5);
      igp_top_test::FAULT_PUF_STATUS + 6: force u_dut.puf_status = unit_status_e'(3'd6);
      igp_top_test::FAULT_PUF_STATUS + 7: force u_dut.puf_status = unit_status_e'(3'd7);
      igp_top_test::FAULT_HELPER_STATUS + 5: force u_dut.hlp_status = unit_status_e'(3'd5);
      igp_top_test::FAULT_HELPER_STATUS + 6: force u_dut.hlp_status = unit_status_e'(3'd6);
      igp_top_test::FAULT_HELPER_STATUS + 7: force u_dut.hlp_status = unit_status_e'(3'd7);
      igp_top_test::FAULT_STATUS_RELEASE: begin
        release u_dut.puf_status;
        release u_dut.hlp_status;
        $asserton(0, u_dut.u_regs.u_dispatch);
      end
      default: $fatal(1, "unknown unit status action %0d", action);
    endcase
    fault.fault_cycle = ctl.cycle;
  endtask

  // Serve the requests of the test
  always @(negedge clk) begin
    if (fault.served != fault.requests) begin
      if (fault.action == igp_top_test::FAULT_COUNT_ROWS) fault.rows_set = wram_rows_set();
      else if (fault.action >= igp_top_test::FAULT_PUF_STATUS) force_status(fault.action);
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
