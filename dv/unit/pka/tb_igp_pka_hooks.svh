// Engine hooks of the testbench

  // Every hierarchical name into the engine that the testbench uses stands in this
  // block or in the generated register list: the program counter and phase for the
  // trace and the fault triggers, the data registers that must read zero at the run's
  // done, and the deposit and force targets.

  function automatic logic [8:0] hook_pc();
    return u_dut.u_seq.pc_r;
  endfunction

  // Tell whether the sequencer is in a phase (one-hot bit: 1 fetch, 2 load, 3 execute,
  // 4 store, 5 decode)
  function automatic bit hook_phase(input int unsigned phase);
    return u_dut.u_seq.fsm_r[phase];
  endfunction

  // The output register's load enable
  function automatic bit hook_out_load();
    return u_dut.out_load;
  endfunction

  // Tell whether the multiplier's stages ahead of its output register hold data
  function automatic bit hook_mul_busy();
    return (u_dut.u_alu.u_mul.low_r != '0) || u_dut.u_alu.u_mul.low_carry_r ||
        (u_dut.u_alu.u_mul.high_sum_r != '0) || (u_dut.u_alu.u_mul.high_carry_r != '0);
  endfunction

  // Program counter, phase and phase cycle, packed for the trace
  function automatic logic [31:0] hook_step();
    return {u_dut.u_seq.pc_r, u_dut.u_seq.fsm_r, 18'(u_dut.u_seq.count_r)};
  endfunction

  // Name every data register that is not all zero, an unknown bit counting as set. The
  // list is generated from the elaborated engine, control and result state left out.
`include "pka_flops.svh"

  function automatic bit hook_regs_zero(output string regs);
    return hook_data_zero(regs);
  endfunction

  // ALU register deposit: index bits 3:0 pick a_r, b_r, acc_r or both operands, bits 7:4
  // the 64-bit word
  task automatic hook_deposit_reg(input int unsigned index, input logic [63:0] mask);
    int unsigned position;
    position = 64 * ((index >> 4) & 'hf);
    case (index & 'hf)
      0: u_dut.u_alu.a_r[position+:64] = u_dut.u_alu.a_r[position+:64] ^ mask;
      1: u_dut.u_alu.b_r[position+:64] = u_dut.u_alu.b_r[position+:64] ^ mask;
      2: u_dut.u_alu.acc_r[position+:64] = u_dut.u_alu.acc_r[position+:64] ^ mask;
      3: begin
        u_dut.u_alu.a_r[position+:64] = u_dut.u_alu.a_r[position+:64] ^ mask;
        u_dut.u_alu.b_r[position+:64] = u_dut.u_alu.b_r[position+:64] ^ mask;
      end
      default: $fatal(1, "no engine register %0d", index);
    endcase
  endtask

  // Swap mask, inverted whatever its width
  task automatic hook_deposit_swap();
    u_dut.u_alu.mask_r = ~u_dut.u_alu.mask_r;
  endtask

  // One bit of the scalar register
  task automatic hook_deposit_scalar(input int unsigned position);
    u_dut.u_alu.scalar_r[position] = ~u_dut.u_alu.scalar_r[position];
  endtask

  // Base point constant, forced to a value of the case
  logic [P256_W-1:0] base_forced = '0;
  task automatic hook_force_base(input logic [P256_W-1:0] value);
    base_forced = value;
    force u_dut.u_alu.const_value = base_forced;
  endtask
  task automatic hook_release_base();
    release u_dut.u_alu.const_value;
  endtask

  // Load source of the output register, forced to a value of the case
  logic [OUT_W-1:0] outsrc_forced = '0;
  task automatic hook_force_outsrc(input logic [OUT_W-1:0] value);
    outsrc_forced = value;
    force u_dut.alu_result = outsrc_forced;
  endtask
  task automatic hook_release_outsrc();
    release u_dut.alu_result;
  endtask
