// Engine arithmetic unit

module igp_pka_alu
  import igp_pkg::*;
  import igp_pka_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_clear,
    input  pka_op_e                     i_op,
    input  logic                        i_modulus,
    input  logic                        i_less,
    input  logic    [    ELEMENT_W-1:0] i_aux,
    input  logic                        i_load,
    input  logic    [ LOAD_INDEX_W-1:0] i_load_index,
    input  logic    [  WRAM_DATA_W-1:0] i_row,
    input  logic                        i_exec,
    input  logic    [ STEP_COUNT_W-1:0] i_count,
    input  logic                        i_take,
    input  logic                        i_record,
    input  logic                        i_store,
    input  logic    [STORE_INDEX_W-1:0] i_store_index,
    output logic    [  WRAM_DATA_W-1:0] o_row,
    output logic                        o_equal,
    output logic                        o_zero,
    input  logic    [        OUT_W-1:0] i_out,
    output logic    [        OUT_W-1:0] o_result,
    output logic                        o_empty
);

  localparam int unsigned MUL_SLOT_W = $clog2(MUL_SLOTS);
  localparam int unsigned PHASE_W = $clog2(CHAIN_STEP);
  localparam logic [PHASE_W-1:0] SELECT_PHASE = PHASE_W'(CHAIN_STEP - 1);
  localparam logic [PHASE_W-1:0] LAST_SUM_PHASE = PHASE_W'(CHAINS - 1);
  localparam logic [MUL_SLOT_W-1:0] LAST_SLOT = MUL_SLOT_W'(MUL_SLOTS - 1);
  localparam logic [STEP_COUNT_W-1:0] MOVE_COUNT = STEP_COUNT_W'(MUL_MOVE);
  localparam logic [STEP_COUNT_W-1:0] MAD_LAST = STEP_COUNT_W'(MAD_CYCLES - 1);
  localparam logic [STEP_COUNT_W-1:0] RED_LAST = STEP_COUNT_W'(RED_CYCLES - 1);
  localparam logic [LOAD_INDEX_W-1:0] LAST_LOAD = LOAD_INDEX_W'(2 * ELEMENT_ROWS - 1);
  localparam int unsigned SMALL_W = 2;
  localparam int unsigned TOTAL_W = 36;

  // Montgomery issue slots of one iteration. The word factor waits for t_0 of the
  // iteration, which leaves the accumulator MUL_LATENCY cycles after slot 0.
  localparam logic [MUL_SLOT_W-1:0] SLOT_FACTOR = MUL_SLOT_W'(MUL_LATENCY + 1);
  localparam logic [MUL_SLOT_W-1:0] SLOT_FIRST_FOLD = MUL_SLOT_W'(WORDS + 1);
  localparam logic [MUL_SLOT_W-1:0] SLOT_REDUCE = MUL_SLOT_W'(WORDS + 2);
  localparam logic [MUL_SLOT_W-1:0] SLOT_LAST_FOLD = MUL_SLOT_W'(MUL_SLOTS - 1);

  // What the accumulator does with a product as it leaves the multiplier
  typedef enum logic [2:0] {
    ACC_NONE   = 3'd0,
    ACC_T      = 3'd1,  // t_j + product + carry, shift t by a word
    ACC_DROP   = 3'd2,  // t_0 + m n_0, keep only the carry
    ACC_CARRY  = 3'd3,  // t_8 + carry, top bit aside
    ACC_FOLD   = 3'd4,  // t_8 + top + carry into two words
    ACC_FACTOR = 3'd5,  // m = t_0 n' mod 2^32
    ACC_WIDE   = 3'd6   // multiply-add into {b, a}
  } acc_e;

  typedef struct packed {
    acc_e kind;
    logic fresh;  // start a carry chain
    logic low;    // keep the sum as t_0 for the word factor
  } tag_t;

  // The tag of the product that leaves next, decoded into one flag for each kind
  typedef struct packed {
    logic t;
    logic drop;
    logic carry;
    logic fold;
    logic factor;
    logic wide;
    logic fresh;
    logic low;
  } leave_t;

  // Operands, accumulator and mask
  logic [P256_W-1:0] a_r;
  logic [P256_W-1:0] a_nxt;
  logic [P256_W-1:0] b_r;
  logic [P256_W-1:0] b_nxt;
  logic [ACC_W-1:0] acc_r;
  logic [ACC_W-1:0] acc_nxt;
  logic top_r;
  logic top_nxt;
  // The accumulator carry is kept as the last product's high word plus a carry_word carry,
  // so that no add runs over more than 34 bits in a cycle
  logic [WORD_W-1:0] pending_r;
  logic [WORD_W-1:0] pending_nxt;
  logic [SMALL_W-1:0] carry_r;
  logic [SMALL_W-1:0] carry_nxt;
  logic [WORD_W-1:0] low_r;
  logic [WORD_W-1:0] low_nxt;
  logic [WORD_W-1:0] factor_r;
  logic [WORD_W-1:0] factor_nxt;
  logic extra_r;
  logic extra_nxt;
  logic chain_carry_r;
  logic chain_carry_nxt;
  logic reduce_carry_r;
  logic reduce_carry_nxt;
  logic mask_r;
  logic mask_nxt;
  logic [LADDER_BITS-1:0] scalar_r;
  logic [LADDER_BITS-1:0] scalar_nxt;
  logic [LADDER_BITS-1:0] executed_r;
  logic [LADDER_BITS-1:0] executed_nxt;

  // Schedule counters
  logic [MUL_SLOT_W-1:0] slot_r;
  logic [MUL_SLOT_W-1:0] slot_nxt;
  logic [WORD_INDEX_W-1:0] iteration_r;
  logic [WORD_INDEX_W-1:0] iteration_nxt;
  logic [PHASE_W-1:0] phase_r;
  logic [PHASE_W-1:0] phase_nxt;

  // Multiplier and its tags
  logic [WORD_W-1:0] mul_x;
  logic [WORD_W-1:0] mul_y;
  logic [2*WORD_W-1:0] product;
  logic mul_empty;
  tag_t issue_tag;
  tag_t [MUL_LATENCY-2:0] tag_r;
  tag_t next_tag;
  leave_t leaving_r;
  leave_t leaving_nxt;

  logic [P256_W-1:0] modulus_value;
  logic [P256_W-1:0] reduce_value;
  logic [P256_W-1:0] const_value;
  logic [WORD_W-1:0] word_factor;
  logic [WORD_INDEX_W-1:0] operand_word;
  logic [WORD_INDEX_W-1:0] modulus_word;
  logic [WORD_INDEX_W-1:0] scale_word;
  logic mul_issue;
  logic mad_issue;
  logic chaining;
  logic chain_sum_step;
  logic chain_reduce_step;
  logic chain_select;
  logic [P256_W-1:0] chosen;
  logic choose;

  // Accumulator add
  logic [WORD_W:0] head;
  logic [WORD_W-1:0] head_r;
  logic [WORD_W-1:0] head_nxt;
  logic [WORD_W-1:0] pending_in;
  logic [SMALL_W-1:0] carry_in;
  logic [TOTAL_W-1:0] add_a;
  logic [TOTAL_W-1:0] add_b;
  // The sum of a product word, a head word and the carry fits 34 bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TOTAL_W:0] total;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WORD_W+SMALL_W-1:0] sum;

  // Operation flags
  logic op_sub_r;
  logic op_red_r;
  logic op_sel_r;
  logic op_chain_r;
  logic op_mul_r;
  logic minus_one_r;

  // Steps of a multiplication, known a cycle ahead: the move of the Montgomery sum and
  // the add chain after it
  logic move_r;
  logic move_nxt;
  logic mul_chain_r;
  logic mul_chain_nxt;

  // Add chain
  logic [CHAIN_W:0] chain_sum;
  logic [CHAIN_W:0] reduce_sum;
  logic [CHAIN_W-1:0] chain_a;
  logic [CHAIN_W-1:0] chain_b;
  logic [CHAIN_W-1:0] chain_k_r;
  logic [CHAIN_W-1:0] chain_k_nxt;
  logic [CHAIN_W-1:0] addend_r;
  logic [CHAIN_W-1:0] addend_nxt;
  logic [CHAIN_W-1:0] next_word;
  logic chain_prepare;
  logic chain_restart;
  logic [CHAIN_INDEX_W-1:0] next_reduce_word;

  // Decode the operation one cycle after the fetch, off the adder paths. Every
  // operation that uses these flags loads its operands first, so they are settled when
  // it executes.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      op_sub_r <= 1'b0;
      op_red_r <= 1'b0;
      op_sel_r <= 1'b0;
      op_chain_r <= 1'b0;
      op_mul_r <= 1'b0;
      minus_one_r <= 1'b0;
    end else begin
      op_sub_r <= (i_op == PO_SUB);
      op_red_r <= (i_op == PO_RED);
      op_sel_r <= (i_op == PO_SEL);
      op_chain_r <= (i_op == PO_ADD) || (i_op == PO_SUB) || (i_op == PO_RED);
      op_mul_r <= (i_op == PO_MUL);
      minus_one_r <= i_less || (i_op == PO_RED);
    end
  end

  // Flag the move and the add chain of a multiplication from registers, so that the
  // count compares stay off the operand registers' select
  assign move_nxt = i_exec && op_mul_r && (i_count == MOVE_COUNT - 1'b1);
  assign mul_chain_nxt = move_r || (mul_chain_r && (phase_r != SELECT_PHASE));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      move_r <= 1'b0;
      mul_chain_r <= 1'b0;
    end else begin
      move_r <= move_nxt;
      mul_chain_r <= mul_chain_nxt;
    end
  end

  // Moduli: the multiplier's, and the even one of the reduction and the multiply-add
  assign modulus_value = (i_modulus == MODULUS_N) ? P256_N : P256_P;
  assign reduce_value = {modulus_value[P256_W-1:1], modulus_value[0] & !minus_one_r};
  assign word_factor = (i_modulus == MODULUS_N) ? P256_N_FACTOR : P256_P_FACTOR;
  assign const_value = (i_aux < ELEMENT_W'(NUM_CONSTS)) ? CONSTS[i_aux] : '0;

  // Issue one product a cycle
  assign mul_issue = i_exec && (i_op == PO_MUL) && (i_count < STEP_COUNT_W'(MUL_ISSUE));
  assign mad_issue = i_exec && (i_op == PO_MAD) && (i_count < STEP_COUNT_W'(MAD_ISSUE));

  // Slots before and after the factor take a_j b_i, the slots after the first fold m n_j
  assign operand_word = (slot_r < SLOT_FACTOR) ? WORD_INDEX_W'(slot_r) :
      WORD_INDEX_W'(slot_r - MUL_SLOT_W'(1));
  assign modulus_word = WORD_INDEX_W'(slot_r - SLOT_REDUCE);
  assign scale_word = WORD_INDEX_W'(i_count[WORD_INDEX_W:0] - 1'b1);

  always_comb begin
    mul_x = '0;
    mul_y = '0;
    issue_tag = '{kind: ACC_NONE, fresh: 1'b0, low: 1'b0};
    if (mul_issue) begin
      if (slot_r == SLOT_FACTOR) begin
        mul_x = low_r;
        mul_y = word_factor;
        issue_tag.kind = ACC_FACTOR;
      end else if (slot_r < SLOT_FIRST_FOLD) begin
        mul_x = a_r[WORD_W*operand_word+:WORD_W];
        mul_y = b_r[WORD_W*iteration_r+:WORD_W];
        issue_tag.kind = ACC_T;
        issue_tag.fresh = (slot_r == '0);
        issue_tag.low = (slot_r == '0);
      end else if (slot_r == SLOT_FIRST_FOLD) begin
        issue_tag.kind = ACC_CARRY;
      end else if (slot_r < SLOT_LAST_FOLD) begin
        mul_x = modulus_value[WORD_W*modulus_word+:WORD_W];
        mul_y = factor_r;
        issue_tag.kind = (slot_r == SLOT_REDUCE) ? ACC_DROP : ACC_T;
        issue_tag.fresh = (slot_r == SLOT_REDUCE);
      end else begin
        issue_tag.kind = ACC_FOLD;
      end
    end

    // Multiply-add: scale word 0 against the constant on words 0 to 7 of {b, a},
    // carries up to word 15, then scale word 1 on words 1 to 8 with its carries
    if (mad_issue) begin
      issue_tag.kind  = ACC_WIDE;
      issue_tag.fresh = (i_count[WORD_INDEX_W:0] == '0);
      if (!i_count[WORD_INDEX_W+1]) begin
        if (!i_count[WORD_INDEX_W]) begin
          mul_x = reduce_value[WORD_W*i_count[WORD_INDEX_W-1:0]+:WORD_W];
          mul_y = acc_r[WORD_W-1:0];
        end
      end else if ((i_count[WORD_INDEX_W:0] != '0) &&
                   (i_count[WORD_INDEX_W:0] <= (WORD_INDEX_W + 1)'(WORDS))) begin
        mul_x = reduce_value[WORD_W*scale_word+:WORD_W];
        mul_y = acc_r[2*WORD_W-1:WORD_W];
      end
    end
  end

  igp_pka_mul u_mul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_clear  (i_clear),
      .i_x      (mul_x),
      .i_y      (mul_y),
      .o_product(product),
      .o_empty  (mul_empty)
  );

  // Tags travel beside the product, and the last stage holds the tag decoded, so that
  // no kind compare sits in front of the accumulator add
  assign next_tag = tag_r[MUL_LATENCY-2];
  always_comb begin
    leaving_nxt = '0;
    leaving_nxt.t = (next_tag.kind == ACC_T);
    leaving_nxt.drop = (next_tag.kind == ACC_DROP);
    leaving_nxt.carry = (next_tag.kind == ACC_CARRY);
    leaving_nxt.fold = (next_tag.kind == ACC_FOLD);
    leaving_nxt.factor = (next_tag.kind == ACC_FACTOR);
    leaving_nxt.wide = (next_tag.kind == ACC_WIDE);
    leaving_nxt.fresh = next_tag.fresh;
    leaving_nxt.low = next_tag.low;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      tag_r <= '0;
      leaving_r <= '0;
    end else begin
      tag_r <= {tag_r[MUL_LATENCY-3:0], issue_tag};
      leaving_r <= leaving_nxt;
    end
  end

  // Accumulate the product that leaves the multiplier: its low word, the head word and
  // the carry, compressed to two vectors and added
  assign head = {leaving_r.fold && top_r, head_r};
  assign pending_in = leaving_r.fresh ? '0 : pending_r;
  assign carry_in = leaving_r.fresh ? '0 : carry_r;

  always_comb begin
    logic [TOTAL_W-1:0] first_sum;
    logic [TOTAL_W-1:0] first_carry;
    logic [TOTAL_W-1:0] carry_word;
    first_sum = TOTAL_W'(product[WORD_W-1:0]) ^ TOTAL_W'(head) ^ TOTAL_W'(pending_in);
    first_carry = ((TOTAL_W'(product[WORD_W-1:0]) & TOTAL_W'(head)) |
                   (TOTAL_W'(product[WORD_W-1:0]) & TOTAL_W'(pending_in)) |
                   (TOTAL_W'(head) & TOTAL_W'(pending_in))) << 1;
    carry_word = TOTAL_W'(carry_in);
    add_a = first_sum ^ first_carry ^ carry_word;
    add_b = ((first_sum & first_carry) | (first_sum & carry_word) | (first_carry & carry_word)) << 1;
  end

  igp_pka_add #(
      .WIDTH(TOTAL_W)
  ) u_acc_add (
      .i_a    (add_a),
      .i_b    (add_b),
      .i_carry(1'b0),
      .o_sum  (total)
  );
  assign sum = total[WORD_W+SMALL_W-1:0];

  // Add chain: a + b, a - b or 2r plus the next input bit one word a cycle in phases 0
  // to 3, the modulus subtracted from each word (or added after a subtraction) one
  // cycle behind in phases 1 to 4, and the masked select in phase 5
  assign chaining = (i_exec && op_chain_r) || mul_chain_r;
  assign chain_sum_step = chaining && (phase_r <= LAST_SUM_PHASE);
  assign chain_reduce_step = chaining && (phase_r != '0) && (phase_r != SELECT_PHASE);
  assign chain_select = chaining && (phase_r == SELECT_PHASE);
  assign chain_a = a_r[CHAIN_W-1:0];
  assign chain_b = addend_r;

  // Take the second operand and the carry of each sum step a cycle ahead, so that no
  // operation flag sits in front of the adders. The operands shift down a word a step,
  // so the next word is always the second one, also in the last load cycle. A further
  // reduction step takes its first word from the select.
  assign chain_prepare = (i_load && op_chain_r && (i_load_index == LAST_LOAD)) ||
      (chaining && (phase_r < LAST_SUM_PHASE));
  assign chain_restart = chain_select && op_red_r && (i_count != RED_LAST);
  assign next_word = op_red_r ? a_r[2*CHAIN_W-1:CHAIN_W] : b_r[2*CHAIN_W-1:CHAIN_W];

  // Fetch the modulus word of the next reduce step a cycle ahead, so that the modulus
  // select and the phase decode stay off the adder. Phase p subtracts word p - 1, and
  // the phases only count up, so the next word is the current phase.
  assign next_reduce_word = CHAIN_INDEX_W'(phase_r);
  always_comb begin
    chain_k_nxt = '0;
    if (i_exec) begin
      chain_k_nxt = op_sub_r ? reduce_value[CHAIN_W*next_reduce_word+:CHAIN_W] :
          ~reduce_value[CHAIN_W*next_reduce_word+:CHAIN_W];
    end
  end

  igp_pka_add #(
      .WIDTH(CHAIN_W)
  ) u_chain_add (
      .i_a    (chain_a),
      .i_b    (chain_b),
      .i_carry(chain_carry_r),
      .o_sum  (chain_sum)
  );

  igp_pka_add #(
      .WIDTH(CHAIN_W)
  ) u_reduce_add (
      .i_a    (a_r[P256_W-1:P256_W-CHAIN_W]),
      .i_b    (chain_k_r),
      .i_carry(reduce_carry_r),
      .o_sum  (reduce_sum)
  );

  // Keep the reduced value unless the sum stayed below the modulus, or a difference
  // did not borrow. Both values are always formed.
  always_comb begin
    if (op_sub_r) begin
      choose = !chain_carry_r;
    end else if (op_sel_r) begin
      choose = mask_r;
    end else begin
      choose = chain_carry_r || reduce_carry_r || extra_r;
    end
  end
  assign chosen = (b_r & {P256_W{choose}}) | (a_r & {P256_W{!choose}});

  // Schedule counters
  always_comb begin
    slot_nxt = '0;
    iteration_nxt = '0;
    phase_nxt = '0;
    if (mul_issue) begin
      slot_nxt = (slot_r == LAST_SLOT) ? '0 : slot_r + 1'b1;
      iteration_nxt = (slot_r == LAST_SLOT) ? iteration_r + 1'b1 : iteration_r;
    end
    if (chaining) begin
      phase_nxt = (phase_r == SELECT_PHASE) ? '0 : phase_r + 1'b1;
    end
  end

  // Registers
  always_comb begin
    a_nxt = a_r;
    b_nxt = b_r;
    acc_nxt = acc_r;
    top_nxt = top_r;
    pending_nxt = pending_r;
    carry_nxt = carry_r;
    low_nxt = low_r;
    factor_nxt = factor_r;
    extra_nxt = extra_r;
    chain_carry_nxt = chain_carry_r;
    reduce_carry_nxt = reduce_carry_r;
    mask_nxt = mask_r;
    scalar_nxt = scalar_r;
    executed_nxt = executed_r;

    // Load a row: the first four into a, or t for a reduction; the next four into b,
    // or a for a reduction; a ninth into the scale words of the multiply-add
    if (i_load) begin
      if (i_load_index[LOAD_INDEX_W-1]) begin
        acc_nxt[2*WORD_W-1:0] = i_row;
      end else if (!i_load_index[ROW_INDEX_W] && (i_op == PO_RED)) begin
        acc_nxt[P256_W-1:0] = {i_row, acc_r[P256_W-1:WRAM_DATA_W]};
      end else if (!i_load_index[ROW_INDEX_W] || (i_op == PO_RED)) begin
        a_nxt = {i_row, a_r[P256_W-1:WRAM_DATA_W]};
      end else begin
        b_nxt = {i_row, b_r[P256_W-1:WRAM_DATA_W]};
      end
    end

    // Take the next scalar bit into the mask
    if (i_take) begin
      mask_nxt   = scalar_r[LADDER_BITS-1];
      scalar_nxt = {scalar_r[LADDER_BITS-2:0], 1'b0};
    end

    // Accumulate
    if (leaving_r.t) begin
      acc_nxt = {sum[WORD_W-1:0], acc_r[ACC_W-1:WORD_W]};
      pending_nxt = product[2*WORD_W-1:WORD_W];
      carry_nxt = sum[WORD_W+:SMALL_W];
      if (leaving_r.low) begin
        low_nxt = sum[WORD_W-1:0];
      end
    end
    if (leaving_r.drop) begin
      acc_nxt = {{WORD_W{1'b0}}, acc_r[ACC_W-1:WORD_W]};
      pending_nxt = product[2*WORD_W-1:WORD_W];
      carry_nxt = sum[WORD_W+:SMALL_W];
    end
    if (leaving_r.carry) begin
      acc_nxt = {sum[WORD_W-1:0], acc_r[ACC_W-1:WORD_W]};
      top_nxt = sum[WORD_W];
      pending_nxt = '0;
      carry_nxt = '0;
    end
    if (leaving_r.fold) begin
      acc_nxt = {WORD_W'(sum[WORD_W+:SMALL_W]), sum[WORD_W-1:0], acc_r[ACC_W-1:2*WORD_W]};
      top_nxt = 1'b0;
      pending_nxt = '0;
      carry_nxt = '0;
    end
    if (leaving_r.factor) begin
      factor_nxt = product[WORD_W-1:0];
    end
    if (leaving_r.wide) begin
      {b_nxt, a_nxt} = {sum[WORD_W-1:0], b_r, a_r[P256_W-1:WORD_W]};
      pending_nxt = product[2*WORD_W-1:WORD_W];
      carry_nxt = sum[WORD_W+:SMALL_W];
    end

    // Move the Montgomery sum into the add chain, which subtracts the modulus once
    if (move_r) begin
      a_nxt = acc_r[P256_W-1:0];
      b_nxt = '0;
      extra_nxt = acc_r[P256_W];
      acc_nxt = '0;
      low_nxt = '0;
      factor_nxt = '0;
      pending_nxt = '0;
      carry_nxt = '0;
    end

    // Add chain: sums into a, differences with the modulus into b, then the select
    if (chain_sum_step) begin
      a_nxt = {chain_sum[CHAIN_W-1:0], a_r[P256_W-1:CHAIN_W]};
      chain_carry_nxt = chain_sum[CHAIN_W];
    end
    if (chaining && !chain_select) begin
      b_nxt = {
        chain_reduce_step ? reduce_sum[CHAIN_W-1:0] : {CHAIN_W{1'b0}}, b_r[P256_W-1:CHAIN_W]
      };
    end
    if (chain_reduce_step) begin
      reduce_carry_nxt = reduce_sum[CHAIN_W];
    end
    if (chaining && (phase_r == '0)) begin
      reduce_carry_nxt = !op_sub_r;
    end
    if (chain_select) begin
      a_nxt = chosen;
      b_nxt = '0;
      chain_carry_nxt = 1'b0;
      reduce_carry_nxt = 1'b0;
      extra_nxt = 1'b0;
      if (op_red_r) begin
        acc_nxt[P256_W-1:0] = {acc_r[P256_W-2:0], 1'b0};
      end
    end

    // Single-cycle operations
    if (i_exec) begin
      case (i_op)
        PO_SEL: begin
          a_nxt = chosen;
          b_nxt = '0;
          if (i_record) begin
            executed_nxt = {executed_r[LADDER_BITS-2:0], mask_r};
            mask_nxt = 1'b0;
          end
        end
        PO_CMP, PO_TST, PO_OUT: begin
          a_nxt = '0;
          b_nxt = '0;
        end
        PO_CONST: begin
          a_nxt = const_value;
        end
        PO_SCALAR: begin
          scalar_nxt = {b_r[LADDER_BITS-P256_W-1:0], a_r};
          a_nxt = '0;
          b_nxt = '0;
        end
        PO_EXEC: begin
          a_nxt = executed_r[P256_W-1:0];
          b_nxt = P256_W'(executed_r[LADDER_BITS-1:P256_W]);
          executed_nxt = '0;
        end
        PO_OUTGET: begin
          a_nxt = i_out[OUT_W-1:P256_W];
          b_nxt = i_out[P256_W-1:0];
        end
        default: begin
        end
      endcase
    end

    // The multiply-add ends with its scale words cleared
    if (i_exec && (i_op == PO_MAD) && (i_count == MAD_LAST)) begin
      acc_nxt = '0;
    end

    // Store a row and shift zeros in behind it
    if (i_store) begin
      if (!i_store_index[ROW_INDEX_W]) begin
        a_nxt = {{WRAM_DATA_W{1'b0}}, a_r[P256_W-1:WRAM_DATA_W]};
      end else begin
        b_nxt = {{WRAM_DATA_W{1'b0}}, b_r[P256_W-1:WRAM_DATA_W]};
      end
    end

    // Carries and counters hold nothing between instructions
    if (!i_exec) begin
      pending_nxt = '0;
      carry_nxt = '0;
      top_nxt = 1'b0;
      low_nxt = '0;
      factor_nxt = '0;
      extra_nxt = 1'b0;
      chain_carry_nxt = 1'b0;
      reduce_carry_nxt = 1'b0;
    end

    // Keep the next head word in a register of its own, the multiply-add's from {b, a}
    // and every other from the accumulator, so that the tag flags do not select it in
    // front of the add
    head_nxt   = leaving_nxt.wide ? a_nxt[WORD_W-1:0] : acc_nxt[WORD_W-1:0];

    // Prepare the next sum step: its second operand, and for a first step its carry in,
    // the borrow of a difference or the next input bit of a reduction
    addend_nxt = '0;
    if (chain_prepare) begin
      addend_nxt = op_sub_r ? ~next_word : next_word;
    end
    if (i_load && op_chain_r && (i_load_index == LAST_LOAD)) begin
      chain_carry_nxt = op_sub_r || (op_red_r && acc_r[P256_W-1]);
    end
    if (chain_restart) begin
      addend_nxt = chosen[CHAIN_W-1:0];
      chain_carry_nxt = acc_r[P256_W-2];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      a_r <= '0;
      b_r <= '0;
      acc_r <= '0;
      top_r <= 1'b0;
      pending_r <= '0;
      carry_r <= '0;
      low_r <= '0;
      factor_r <= '0;
      extra_r <= 1'b0;
      chain_carry_r <= 1'b0;
      reduce_carry_r <= 1'b0;
      mask_r <= 1'b0;
      scalar_r <= '0;
      executed_r <= '0;
      slot_r <= '0;
      iteration_r <= '0;
      phase_r <= '0;
      chain_k_r <= '0;
      addend_r <= '0;
      head_r <= '0;
    end else begin
      a_r <= a_nxt;
      b_r <= b_nxt;
      acc_r <= acc_nxt;
      top_r <= top_nxt;
      pending_r <= pending_nxt;
      carry_r <= carry_nxt;
      low_r <= low_nxt;
      factor_r <= factor_nxt;
      extra_r <= extra_nxt;
      chain_carry_r <= chain_carry_nxt;
      reduce_carry_r <= reduce_carry_nxt;
      mask_r <= mask_nxt;
      scalar_r <= scalar_nxt;
      executed_r <= executed_nxt;
      slot_r <= slot_nxt;
      iteration_r <= iteration_nxt;
      phase_r <= phase_nxt;
      chain_k_r <= chain_k_nxt;
      addend_r <= addend_nxt;
      head_r <= head_nxt;
    end
  end

  // Outputs
  assign o_row = i_store_index[ROW_INDEX_W] ? b_r[WRAM_DATA_W-1:0] : a_r[WRAM_DATA_W-1:0];
  assign o_equal = (a_r == b_r);
  assign o_zero = (a_r == '0);
  assign o_result = {a_r, b_r};
  assign o_empty = (a_r == '0) && (b_r == '0) && (acc_r == '0) && !top_r &&
      (pending_r == '0) && (carry_r == '0) && (low_r == '0) && (factor_r == '0) && !extra_r &&
      !chain_carry_r && !reduce_carry_r && !mask_r && (scalar_r == '0) &&
      (executed_r == '0) && mul_empty && (tag_r == '0) && (leaving_r == '0) &&
      (chain_k_r == '0) && (addend_r == '0) && (head_r == '0);

`ifndef SYNTHESIS
  // Antecedents that span an edge also check the reset, because a reset held low for one
  // edge only has risen again before the assertions run at that edge

  // Loads, execution and stores never overlap
  a_phases :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({i_load, i_exec, i_store}));

  // The mask is taken and recorded once in a ladder step
  a_take_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> !mask_r);

  // The accumulator is idle outside the execute phase, with the multiplier drained
  a_acc_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_exec |-> (leaving_r == '0) && (issue_tag.kind == ACC_NONE));

  // A Montgomery sum is below twice the modulus when it moves into the chain
  a_mul_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_exec && (i_op == PO_MUL) && (i_count == MOVE_COUNT) |->
      (acc_r[ACC_W-1:P256_W+1] == '0) && !top_r);

  // The accumulator sum never needs its top bits
  a_sum_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (leaving_r != '0) |-> (total[TOTAL_W:WORD_W+SMALL_W] == '0));

  // The operation flags match the held operation whenever they are used
  a_flags_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_exec && (i_op inside {PO_ADD, PO_SUB, PO_RED, PO_MUL, PO_SEL, PO_MAD}) |->
      (op_sub_r == (i_op == PO_SUB)) && (op_red_r == (i_op == PO_RED)) &&
      (op_sel_r == (i_op == PO_SEL)) && (op_mul_r == (i_op == PO_MUL)) &&
      (minus_one_r == (i_less || (i_op == PO_RED))) &&
      (op_chain_r == (i_op inside {PO_ADD, PO_SUB, PO_RED})));

  // The multiplication flags follow the execute count
  a_move_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      move_r == (i_exec && (i_op == PO_MUL) && (i_count == MOVE_COUNT)));
  a_mul_chain_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mul_chain_r == (i_exec && (i_op == PO_MUL) && (i_count > MOVE_COUNT)));

  // The registered head, operand and carries equal what they stand in for
  a_head_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_r == (leaving_r.wide ? a_r[WORD_W-1:0] : acc_r[WORD_W-1:0]));
  a_addend_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chain_sum_step |-> (addend_r == (op_sub_r ? ~b_r[CHAIN_W-1:0] :
      op_red_r ? a_r[CHAIN_W-1:0] : b_r[CHAIN_W-1:0])));
  a_first_carry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chain_sum_step && (phase_r == '0) |->
      (chain_carry_r == (op_sub_r || (op_red_r && acc_r[P256_W-1]))));
  a_first_borrow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chain_reduce_step && (phase_r == PHASE_W'(1)) |-> (reduce_carry_r == !op_sub_r));

  // The schedule counters stay in range
  a_phase_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_r <= SELECT_PHASE);
  a_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_r <= LAST_SLOT);

  // Each adder gives the plain sum of its inputs
  a_adders :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (total == {1'b0, add_a} + {1'b0, add_b}) &&
      (chain_sum == {1'b0, chain_a} + {1'b0, chain_b} + (CHAIN_W + 1)'(chain_carry_r)) &&
      (reduce_sum == {1'b0, a_r[P256_W-1:P256_W-CHAIN_W]} + {1'b0, chain_k_r} +
      (CHAIN_W + 1)'(reduce_carry_r)));
`endif

endmodule
