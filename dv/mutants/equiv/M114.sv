// Engine sequencer miter for mutant M114

module m114_miter
  import igp_pkg::*;
  import igp_pka_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_clear,
    input logic       i_start,
    input logic       i_sign,
    input pka_instr_t i_instr
);

  // Outputs of one copy
  typedef struct packed {
    logic end_pulse;
    logic busy;
    logic [PC_W-1:0] pc;
    logic ram_req;
    logic ram_we;
    logic [WRAM_ADDR_W-1:0] ram_addr;
    pka_instr_t instr;
    logic load;
    logic [LOAD_INDEX_W-1:0] load_index;
    logic exec;
    logic [STEP_COUNT_W-1:0] count;
    logic take;
    logic record;
    logic store;
    logic [STORE_INDEX_W-1:0] store_index;
    logic code_write;
    logic retry_test;
    logic out_load;
    logic fsm_err;
  } outputs_t;

  outputs_t out_design;
  outputs_t out_mutant;

  igp_pka_seq u_design (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_start      (i_start),
      .i_sign       (i_sign),
      .o_end        (out_design.end_pulse),
      .o_busy       (out_design.busy),
      .o_pc         (out_design.pc),
      .i_instr      (i_instr),
      .o_ram_req    (out_design.ram_req),
      .o_ram_we     (out_design.ram_we),
      .o_ram_addr   (out_design.ram_addr),
      .o_instr      (out_design.instr),
      .o_load       (out_design.load),
      .o_load_index (out_design.load_index),
      .o_exec       (out_design.exec),
      .o_count      (out_design.count),
      .o_take       (out_design.take),
      .o_record     (out_design.record),
      .o_store      (out_design.store),
      .o_store_index(out_design.store_index),
      .o_code_write (out_design.code_write),
      .o_retry_test (out_design.retry_test),
      .o_out_load   (out_design.out_load),
      .o_fsm_err    (out_design.fsm_err)
  );

  igp_pka_seq_mutant u_mutant (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_start      (i_start),
      .i_sign       (i_sign),
      .o_end        (out_mutant.end_pulse),
      .o_busy       (out_mutant.busy),
      .o_pc         (out_mutant.pc),
      .i_instr      (i_instr),
      .o_ram_req    (out_mutant.ram_req),
      .o_ram_we     (out_mutant.ram_we),
      .o_ram_addr   (out_mutant.ram_addr),
      .o_instr      (out_mutant.instr),
      .o_load       (out_mutant.load),
      .o_load_index (out_mutant.load_index),
      .o_exec       (out_mutant.exec),
      .o_count      (out_mutant.count),
      .o_take       (out_mutant.take),
      .o_record     (out_mutant.record),
      .o_store      (out_mutant.store),
      .o_store_index(out_mutant.store_index),
      .o_code_write (out_mutant.code_write),
      .o_retry_test (out_mutant.retry_test),
      .o_out_load   (out_mutant.out_load),
      .o_fsm_err    (out_mutant.fsm_err)
  );

  // One-hot index of the sequencer's fetch state
  localparam int unsigned FETCH = 1;

  // Reset in the first cycle, free afterwards
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;

  // Both copies give the same outputs in every cycle after the first reset
  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (!init_r) assert (out_design == out_mutant);
  end

  // Hold every other register equal for the induction, with one state at a time. The
  // exponent bit may differ only in a fetch cycle, and only the decode cycle after it
  // reads the bit.
  always_comb begin
    if (!init_r) begin
      assert ($countones(u_design.fsm_r) == 1);
      assert (u_design.fsm_r == u_mutant.fsm_r);
      assert (u_design.pc_r == u_mutant.pc_r);
      assert (u_design.instr_r == u_mutant.instr_r);
      assert (u_design.word_r == u_mutant.word_r);
      assert (u_design.count_r == u_mutant.count_r);
      assert (u_design.loop_start_r == u_mutant.loop_start_r);
      assert (u_design.loop_count_r == u_mutant.loop_count_r);
      assert (u_design.loop_modulus_r == u_mutant.loop_modulus_r);
      assert (u_design.sign_r == u_mutant.sign_r);
      assert (u_design.load_r == u_mutant.load_r);
      assert (u_design.load_index_r == u_mutant.load_index_r);
      assert (u_design.end_r == u_mutant.end_r);
      if (!u_design.fsm_r[FETCH]) assert (u_design.exponent_bit_r == u_mutant.exponent_bit_r);
    end
  end

endmodule
