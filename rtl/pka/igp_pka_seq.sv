// Engine program sequencer

module igp_pka_seq
  import igp_pkg::*;
  import igp_pka_pkg::*;
#(
    parameter int unsigned LADDER_COUNT = LADDER_BITS,
    parameter int unsigned EXP_COUNT = EXP_BITS
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_clear,
    input  logic                           i_start,
    input  logic                           i_sign,
    output logic                           o_end,
    output logic                           o_busy,
    output logic       [         PC_W-1:0] o_pc,
    input  pka_instr_t                     i_instr,
    output logic                           o_ram_req,
    output logic                           o_ram_we,
    output logic       [  WRAM_ADDR_W-1:0] o_ram_addr,
    output pka_instr_t                     o_instr,
    output logic                           o_load,
    output logic       [ LOAD_INDEX_W-1:0] o_load_index,
    output logic                           o_exec,
    output logic       [ STEP_COUNT_W-1:0] o_count,
    output logic                           o_take,
    output logic                           o_record,
    output logic                           o_store,
    output logic       [STORE_INDEX_W-1:0] o_store_index,
    output logic                           o_code_write,
    output logic                           o_retry_test,
    output logic                           o_out_load,
    output logic                           o_fsm_err
);

  typedef enum int unsigned {
    S_IDLE   = 0,
    S_FETCH  = 1,
    S_LOAD   = 2,
    S_EXEC   = 3,
    S_STORE  = 4,
    S_DECODE = 5
  } seq_state_e;
  localparam int unsigned NUM_S = 6;
  localparam logic [NUM_S-1:0] FSM_IDLE = NUM_S'(1) << S_IDLE;
  localparam logic [NUM_S-1:0] FSM_FETCH = NUM_S'(1) << S_FETCH;
  localparam logic [NUM_S-1:0] FSM_LOAD = NUM_S'(1) << S_LOAD;
  localparam logic [NUM_S-1:0] FSM_EXEC = NUM_S'(1) << S_EXEC;
  localparam logic [NUM_S-1:0] FSM_STORE = NUM_S'(1) << S_STORE;
  localparam logic [NUM_S-1:0] FSM_DECODE = NUM_S'(1) << S_DECODE;
  localparam logic [LOOP_W-1:0] LADDER_LAST = LOOP_W'(LADDER_COUNT - 1);
  localparam logic [LOOP_W-1:0] EXP_LAST = LOOP_W'(EXP_COUNT - 1);
  localparam logic [$clog2(EXP_BITS)-1:0] EXP_LAST_INDEX = EXP_LAST[$clog2(EXP_BITS)-1:0];

  logic [NUM_S-1:0] fsm_r;
  logic [NUM_S-1:0] fsm_nxt;
  logic [PC_W-1:0] pc_r;
  logic [PC_W-1:0] pc_nxt;
  pka_instr_t instr_r;
  pka_instr_t instr_nxt;
  pka_instr_t word_r;
  pka_instr_t word_nxt;
  logic [STEP_COUNT_W-1:0] count_r;
  logic [STEP_COUNT_W-1:0] count_nxt;
  logic [PC_W-1:0] loop_start_r;
  logic [PC_W-1:0] loop_start_nxt;
  logic [LOOP_W-1:0] loop_count_r;
  logic [LOOP_W-1:0] loop_count_nxt;
  logic loop_modulus_r;
  logic loop_modulus_nxt;
  logic sign_r;
  logic sign_nxt;
  logic load_r;
  logic load_nxt;
  logic load_request;
  logic [LOAD_INDEX_W-1:0] load_index_r;
  logic [LOAD_INDEX_W-1:0] load_index_nxt;
  logic end_r;
  logic end_nxt;

  logic fetching;
  logic decoding;
  logic loading;
  logic executing;
  logic storing;
  logic exponent_bit_r;
  logic exponent_bit_nxt;
  logic [$clog2(EXP_BITS)-1:0] exponent_index_down;
  logic exponent_bit_same;
  logic exponent_bit_down;
  logic exponent_bit_start;
  logic [$clog2(EXP_BITS)-1:0] exponent_index;
  logic skip;
  logic loop_back;
  logic [PC_W-1:0] pc_next;
  logic [LOOP_W-1:0] count_next;
  logic [LOAD_INDEX_W-1:0] rows_in;
  logic [STEP_COUNT_W-1:0] exec_last;
  logic [STORE_INDEX_W:0] rows_out;
  logic instr_done;
  logic [ELEMENT_W-1:0] load_element;

  igp_flop #(
      .WIDTH      (NUM_S),
      .RESET_VALUE(FSM_IDLE)
  ) u_fsm (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (fsm_nxt),
      .o_q    (fsm_r)
  );

  assign fetching = fsm_r[S_FETCH];
  assign decoding = fsm_r[S_DECODE];
  assign loading = fsm_r[S_LOAD];
  assign executing = fsm_r[S_EXEC];
  assign storing = fsm_r[S_STORE];

  // Skip an instruction of the other command, or a multiply on a zero bit of the
  // public exponent. Neither depends on a value the program computes.
  // Form the exponent bit of the next fetch from registers alone: the bit of the
  // current count, of the count after a loop end, or of a new loop's first count. The
  // program table read only picks among them.
  assign exponent_index = loop_count_r[$clog2(EXP_BITS)-1:0];
  assign exponent_index_down = exponent_index - 1'b1;
  assign exponent_bit_same = (loop_modulus_r == MODULUS_N) ? P256_N_EXP[exponent_index] :
      P256_P_EXP[exponent_index];
  assign exponent_bit_down = (loop_modulus_r == MODULUS_N) ? P256_N_EXP[exponent_index_down] :
      P256_P_EXP[exponent_index_down];
  assign exponent_bit_start = (instr_r.modulus == MODULUS_N) ? P256_N_EXP[EXP_LAST_INDEX] :
      P256_P_EXP[EXP_LAST_INDEX];

  always_comb begin
    if (end_nxt || i_clear) begin
      exponent_bit_nxt = 1'b0;
    end else if (executing && (instr_r.op == PO_LOOP)) begin
      exponent_bit_nxt = exponent_bit_start;
    end else if (loop_count_nxt != loop_count_r) begin
      exponent_bit_nxt = exponent_bit_down;
    end else begin
      exponent_bit_nxt = exponent_bit_same;
    end
  end
  assign skip = (word_r.key_only && sign_r) || (word_r.sign_only && !sign_r) ||
      (word_r.exp_bit && !exponent_bit_r);

  // Return to the loop start at a loop end until the count runs out
  always_comb begin
    loop_back = instr_r.loop_end && (loop_count_r != '0);
    if (decoding) begin
      loop_back = word_r.loop_end && (loop_count_r != '0);
    end
  end
  assign pc_next = loop_back ? loop_start_r : pc_r + 1'b1;
  assign count_next = loop_back ? loop_count_r - 1'b1 : loop_count_r;

  // Phase lengths of the held instruction
  assign rows_in = load_rows(instr_r.op);
  assign exec_last = exec_cycles(instr_r.op) - 1'b1;
  assign rows_out = store_rows(instr_r.op);
  assign instr_done = (executing && (count_r == exec_last) && (rows_out == '0)) ||
      (storing && (count_r == STEP_COUNT_W'(rows_out - 1'b1)));

  always_comb begin
    fsm_nxt = fsm_r;
    pc_nxt = pc_r;
    instr_nxt = instr_r;
    count_nxt = count_r;
    loop_start_nxt = loop_start_r;
    loop_count_nxt = loop_count_r;
    loop_modulus_nxt = loop_modulus_r;
    sign_nxt = sign_r;
    end_nxt = 1'b0;

    if (fsm_r[S_IDLE] && i_start) begin
      fsm_nxt  = FSM_FETCH;
      pc_nxt   = '0;
      sign_nxt = i_sign;
    end

    // Fetch the program word into a register of its own, because the table read
    // takes most of a cycle. Then hold the instruction, or pass over a skipped one.
    word_nxt = '0;
    if (fetching) begin
      count_nxt = '0;
      word_nxt  = i_instr;
      fsm_nxt   = FSM_DECODE;
    end
    if (decoding) begin
      instr_nxt = word_r;
      if (skip) begin
        pc_nxt = pc_next;
        loop_count_nxt = count_next;
        fsm_nxt = FSM_FETCH;
      end else begin
        fsm_nxt = (load_rows(word_r.op) != '0) ? FSM_LOAD : FSM_EXEC;
      end
    end

    // Load: one read a cycle, then a cycle for the last row
    if (loading) begin
      count_nxt = count_r + 1'b1;
      if (count_r == STEP_COUNT_W'(rows_in)) begin
        fsm_nxt   = FSM_EXEC;
        count_nxt = '0;
      end
    end

    // Execute
    if (executing) begin
      count_nxt = count_r + 1'b1;
      if (count_r == exec_last) begin
        fsm_nxt   = FSM_STORE;
        count_nxt = '0;
      end
      if (instr_r.op == PO_LOOP) begin
        loop_start_nxt   = pc_r + 1'b1;
        loop_count_nxt   = (instr_r.aux == LOOP_LADDER) ? LADDER_LAST : EXP_LAST;
        loop_modulus_nxt = instr_r.modulus;
      end
      if (instr_r.op == PO_END) begin
        fsm_nxt = FSM_IDLE;
        end_nxt = 1'b1;
      end
    end

    // Store: one write a cycle
    if (storing) begin
      count_nxt = count_r + 1'b1;
    end

    // Next instruction
    if (instr_done && (instr_r.op != PO_END)) begin
      fsm_nxt = FSM_FETCH;
      count_nxt = '0;
      pc_nxt = pc_next;
      if (instr_r.op != PO_LOOP) begin
        loop_count_nxt = count_next;
      end
    end

    // The program end leaves nothing behind
    if (end_nxt || i_clear) begin
      pc_nxt = '0;
      instr_nxt = '0;
      count_nxt = '0;
      loop_start_nxt = '0;
      loop_count_nxt = '0;
      loop_modulus_nxt = 1'b0;
      sign_nxt = 1'b0;
    end
    if (i_clear) begin
      fsm_nxt  = FSM_IDLE;
      end_nxt  = 1'b0;
      word_nxt = '0;
    end
  end

  // Read data arrives the cycle after its request. A clear drops the data, not the
  // request, so that no path runs from the clear to the RAM port.
  assign load_request = loading && (count_r < STEP_COUNT_W'(rows_in));
  assign load_nxt = load_request && !i_clear;
  assign load_index_nxt = load_nxt ? LOAD_INDEX_W'(count_r) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pc_r <= '0;
      instr_r <= '0;
      word_r <= '0;
      count_r <= '0;
      loop_start_r <= '0;
      loop_count_r <= '0;
      loop_modulus_r <= 1'b0;
      sign_r <= 1'b0;
      load_r <= 1'b0;
      load_index_r <= '0;
      end_r <= 1'b0;
      exponent_bit_r <= 1'b0;
    end else begin
      pc_r <= pc_nxt;
      instr_r <= instr_nxt;
      word_r <= word_nxt;
      count_r <= count_nxt;
      loop_start_r <= loop_start_nxt;
      loop_count_r <= loop_count_nxt;
      loop_modulus_r <= loop_modulus_nxt;
      sign_r <= sign_nxt;
      load_r <= load_nxt;
      load_index_r <= load_index_nxt;
      end_r <= end_nxt;
      exponent_bit_r <= exponent_bit_nxt;
    end
  end

  // Work RAM rows: src1, src2 and the aux row on loads, dst and dst + 1 on stores
  always_comb begin
    if (count_r[ROW_INDEX_W+1]) begin
      load_element = instr_r.aux;
    end else if (count_r[ROW_INDEX_W]) begin
      load_element = instr_r.src2;
    end else begin
      load_element = instr_r.src1;
    end
  end

  assign o_ram_req = load_request || storing;
  assign o_ram_we = storing;
  assign o_ram_addr = storing ? ({instr_r.dst, ROW_INDEX_W'(0)} + WRAM_ADDR_W'(count_r)) :
      load_request ? {load_element, count_r[ROW_INDEX_W-1:0]} : '0;

  // ALU control
  assign o_pc = pc_r;
  assign o_instr = instr_r;
  assign o_load = load_r;
  assign o_load_index = load_index_r;
  assign o_exec = executing;
  assign o_count = executing ? count_r : '0;
  assign o_take = loading && (count_r == '0) && (instr_r.op == PO_SEL) && instr_r.shift;
  assign o_record = executing && (instr_r.op == PO_SEL) && instr_r.record;
  assign o_store = storing;
  assign o_store_index = storing ? STORE_INDEX_W'(count_r) : '0;
  assign o_code_write = executing && ((instr_r.op == PO_CMP) || (instr_r.op == PO_CODE) ||
      ((instr_r.op == PO_TST) && !instr_r.retry));
  assign o_retry_test = executing && (instr_r.op == PO_TST) && instr_r.retry;
  assign o_out_load = executing && (instr_r.op == PO_OUT);
  assign o_end = end_r;
  assign o_busy = !fsm_r[S_IDLE] || end_r;
  assign o_fsm_err = !$onehot(fsm_r);

`ifndef SYNTHESIS
  // Antecedents that span an edge also check the reset, because a reset held low for one
  // edge only has risen again before the assertions run at that edge

  // Start only from idle, and the end is one pulse
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> fsm_r[S_IDLE]);
  a_end_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_end |=> !o_end);

  // Every request is a load row or a store row, in the instruction's own elements
  a_req_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ram_req |-> (loading && !o_ram_we) || (storing && o_ram_we));
  a_store_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      storing |-> (count_r < STEP_COUNT_W'(store_rows(
      instr_r.op
  ))));

  // A loop count runs down by one at each loop end
  a_loop_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_rst_n && (loop_count_r != $past(
      loop_count_r
  )) && $past(
      i_rst_n
  ) && !$past(
      i_clear
  ) && !$past(
      executing && (instr_r.op == PO_LOOP)
  ) && !$past(
      end_nxt
  ) |-> (loop_count_r == $past(
      loop_count_r
  ) - 1'b1));

  // The take and record of a ladder step come from the held instruction only
  a_take_sel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_take |-> (instr_r.op == PO_SEL));
  a_record_sel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_record |-> (instr_r.op == PO_SEL));
`endif

endmodule
