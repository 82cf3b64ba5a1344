// Public-key engine hooks

  // Engine states and program points, from the engine's design notes: the one-hot
  // run state of the unit and the fetch, load and execute phases of its sequencer,
  // the instruction that ends each ladder step, and the first instructions after
  // the base point constants, the second private key, the first nonce, the ladder and
  // the first signature
  localparam int unsigned PKA_STATE_RUN = 8;
  localparam int unsigned PKA_PHASE_FETCH = 1;
  localparam int unsigned PKA_PHASE_EXECUTE = 3;
  localparam int unsigned PKA_PC_STEP_END = 130;
  localparam int unsigned PKA_PC_STEP_START = 45;
  localparam int unsigned PKA_PC_AFTER_BASE = 8;
  localparam int unsigned PKA_PC_AFTER_D2 = 15;
  localparam int unsigned PKA_PC_AFTER_K1 = 18;
  localparam int unsigned PKA_PC_CHECK_Z = 131;
  localparam int unsigned PKA_PC_AFTER_S1 = 236;
  localparam int unsigned PKA_ROWS = 232;

  // Work RAM rows of the elements the deposits hit: the base point's x, the second
  // copy of d, the first copy of k, R0's X and Z, and the first s
  localparam int unsigned ROW_GX = 84;
  localparam int unsigned ROW_D2 = 108;
  localparam int unsigned ROW_K1 = 112;
  localparam int unsigned ROW_X0 = 152;
  localparam int unsigned ROW_Z0 = 160;
  localparam int unsigned ROW_S1 = 224;
  localparam int unsigned ELEMENT_ROWS = 4;

  // An ALU operand is hit in this execute cycle of a long instruction, which only
  // the multiplications and reductions reach
  localparam int unsigned ALU_EXECUTE_CYCLE = 40;
  localparam logic [255:0] ALU_FLIP = {1'b1, 154'h0, 1'b1, 99'h0, 1'b1};

  // Deposits of each plan, in the order they come in the run
  localparam int unsigned PLAN_DEPOSITS = 4;

  // Register groups that are not all zero, an unknown bit counting as set
  function automatic logic [3:0] pka_groups_set();
    logic [3:0] set;
    set[0] = (u_dut.u_pka.u_alu.a_r !== '0) || (u_dut.u_pka.u_alu.b_r !== '0) ||
        (u_dut.u_pka.u_alu.acc_r !== '0) || (u_dut.u_pka.u_alu.top_r !== '0) ||
        (u_dut.u_pka.u_alu.pending_r !== '0) || (u_dut.u_pka.u_alu.carry_r !== '0) ||
        (u_dut.u_pka.u_alu.factor_r !== '0) || (u_dut.u_pka.u_alu.low_r !== '0);
    set[1] = (u_dut.u_pka.u_alu.u_mul.x_r !== '0) || (u_dut.u_pka.u_alu.u_mul.y_r !== '0) ||
        (u_dut.u_pka.u_alu.u_mul.part_r !== '0) || (u_dut.u_pka.u_alu.u_mul.low_r !== '0) ||
        (u_dut.u_pka.u_alu.u_mul.low_carry_r !== '0) ||
        (u_dut.u_pka.u_alu.u_mul.high_sum_r !== '0) ||
        (u_dut.u_pka.u_alu.u_mul.high_carry_r !== '0) ||
        (u_dut.u_pka.u_alu.u_mul.product_r !== '0);
    set[2] = (u_dut.u_pka.u_alu.mask_r !== '0) || (u_dut.u_pka.u_alu.scalar_r !== '0) ||
        (u_dut.u_pka.u_alu.executed_r !== '0);
    set[3] = (u_dut.u_pka.out_r !== '0);
    return set;
  endfunction

  // Count the engine's work RAM rows that are not all zero
  function automatic int unsigned pka_rows();
    int unsigned rows = 0;
    for (int unsigned row = 0; row < PKA_ROWS; row++)
    if (u_dut.u_wram.u_ram.mem[row] !== '0) rows++;
    return rows;
  endfunction

  task automatic flip_row(int unsigned row, logic [63:0] mask);
    u_dut.u_wram.u_ram.mem[row] = u_dut.u_wram.u_ram.mem[row] ^ mask;
  endtask

  task automatic clear_element(int unsigned row);
    for (int unsigned i = 0; i < ELEMENT_ROWS; i++) u_dut.u_wram.u_ram.mem[row+i] = '0;
  endtask

  bit attest_armed = 1'b0;
  int unsigned attest_next = 0;
  int unsigned execute_cycles = 0;
  logic [8:0] pka_pc_seen = '0;

  // Tell whether deposit index of the armed plan is due in this cycle
  function automatic bit deposit_due(int unsigned index, logic [8:0] pc, logic [4:0] phase);
    bit fetch = phase[PKA_PHASE_FETCH];
    if (fault.attest_target == igp_top_test::DEPOSIT_ROW) begin
      case (index)
        0: return fetch && pc == 9'(PKA_PC_AFTER_D2);
        1: return fetch && pc == 9'(PKA_PC_AFTER_K1);
        2: return fetch && pc == 9'(PKA_PC_STEP_START) && fault.ladder_steps >= fault.attest_step;
        default: return fetch && pc == 9'(PKA_PC_AFTER_S1);
      endcase
    end
    case (index)
      0: return fetch && pc == 9'(PKA_PC_AFTER_BASE);
      1: return phase[PKA_PHASE_EXECUTE] && execute_cycles == ALU_EXECUTE_CYCLE &&
          fault.ladder_steps >= fault.attest_step;
      2: return fetch && pc == 9'(PKA_PC_CHECK_Z);
      default: return 1'b0;
    endcase
  endfunction

  // Make one deposit of the armed plan. The row plan flips a bit of the second d,
  // the first k, R0's X in the ladder and the first s. The ALU plan flips a bit of
  // the base point's x, three bits of an ALU operand in the ladder, and clears R0's Z
  // before its check.
  task automatic make_deposit(int unsigned index);
    if (fault.attest_target == igp_top_test::DEPOSIT_ROW) begin
      case (index)
        0: flip_row(ROW_D2, 64'h20);
        1: flip_row(ROW_K1, 64'h200);
        2: flip_row(ROW_X0, 64'h2_0000_0000);
        default: flip_row(ROW_S1, 64'h80);
      endcase
    end else begin
      case (index)
        0: flip_row(ROW_GX, 64'h8);
        1: u_dut.u_pka.u_alu.a_r = u_dut.u_pka.u_alu.a_r ^ ALU_FLIP;
        default: clear_element(ROW_Z0);
      endcase
    end
    fault.attest_deposits++;
    if (fault.attest_target == igp_top_test::DEPOSIT_ROW ? index == 2 : index == 1) begin
      fault.attest_fired = 1'b1;
      fault.attest_fired_cycle = ctl.cycle;
      fault.attest_fired_step = fault.ladder_steps;
    end
  endtask

  function automatic int unsigned plan_length();
    return (fault.attest_target == igp_top_test::DEPOSIT_ROW) ? PLAN_DEPOSITS : PLAN_DEPOSITS - 1;
  endfunction

  // Serve the requests of the attest tests
  always @(negedge clk) begin
    if (fault.attest_served != fault.attest_requests) begin
      case (fault.attest_action)
        igp_top_test::ATTEST_ARM: begin
          attest_armed = 1'b1;
          attest_next = 0;
          fault.attest_fired = 1'b0;
          fault.attest_deposits = 0;
        end
        igp_top_test::ATTEST_DISARM: attest_armed = 1'b0;
        igp_top_test::ATTEST_ROWS: fault.pka_rows_set = pka_rows();
        default: $fatal(1, "unknown attest request %0d", fault.attest_action);
      endcase
      fault.attest_served = fault.attest_requests;
    end
  end

  // Follow the engine: its run, the ladder steps, the codes at the run's done, and
  // the deposits of an armed plan
  always @(negedge clk) begin
    logic run;
    logic [8:0] pc;
    logic [4:0] phase;
    run = u_dut.u_pka.fsm_r[PKA_STATE_RUN];
    pc = u_dut.u_pka.u_seq.pc_r;
    phase = u_dut.u_pka.u_seq.fsm_r;
    if (ctl.rst_n !== 1'b1 || run !== 1'b1) begin
      if (fault.pka_run === 1'b1 && ctl.rst_n === 1'b1 && u_dut.u_pka.o_done === 1'b1)
        fault.pka_codes = u_dut.u_pka.code_r;
      execute_cycles = 0;
    end else begin
      if (fault.pka_run !== 1'b1) begin
        fault.ladder_steps = 0;
        fault.pka_runs++;
      end
      if (phase[PKA_PHASE_EXECUTE] === 1'b1 && pc == pka_pc_seen) execute_cycles++;
      else execute_cycles = (phase[PKA_PHASE_EXECUTE] === 1'b1) ? 1 : 0;
      if (phase[PKA_PHASE_EXECUTE] === 1'b1 && pc == 9'(PKA_PC_STEP_END) && execute_cycles == 1)
        fault.ladder_steps++;
      if (u_dut.u_pka.o_done === 1'b1) fault.pka_codes = u_dut.u_pka.code_r;
      if (attest_armed && attest_next < plan_length() && deposit_due(attest_next, pc, phase)) begin
        make_deposit(attest_next);
        attest_next++;
      end
    end
    pka_pc_seen = pc;
    fault.pka_run = run;
    fault.pka_busy = u_dut.u_pka.o_busy;
    fault.pka_clock = u_dut.cg_en[CG_PKA];
    fault.pka_set = pka_groups_set();
  end
