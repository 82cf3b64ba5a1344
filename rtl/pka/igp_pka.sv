// Public-key engine

module igp_pka
  import igp_pkg::*;
  import igp_pka_pkg::*;
#(
    parameter int unsigned LADDER_COUNT = LADDER_BITS,
    parameter int unsigned EXP_COUNT = EXP_BITS
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_clear,
    input  logic                                   i_zeroize,
    input  logic                                   i_start,
    input  pka_step_e                              i_step,
    input  logic                                   i_sign,
    input  pka_hash_e                              i_hash,
    output logic                                   o_done,
    output unit_status_e                           o_status,
    output logic         [NUM_PKA_CHECKS-1:0][1:0] o_codes,
    output logic                                   o_busy,
    input  logic         [     MEASURE_W-1:0]      i_measure,
    input  logic         [       LABEL_W-1:0]      i_label,
    output logic                                   o_lane_valid,
    output logic         [        LANE_W-1:0]      o_lane,
    output logic                                   o_lane_last,
    input  logic                                   i_lane_ready,
    input  logic                                   i_out_valid,
    input  logic         [        LANE_W-1:0]      i_out_a,
    input  logic         [        LANE_W-1:0]      i_out_b,
    output logic                                   o_measure_valid,
    output logic         [        LANE_W-1:0]      o_measure_lane,
    output logic                                   o_ent_req,
    input  logic                                   i_ent_ack,
    input  logic         [              31:0]      i_ent_data,
    output logic                                   o_wram_req,
    output logic                                   o_wram_we,
    output logic         [   WRAM_ADDR_W-1:0]      o_wram_addr,
    output logic         [   WRAM_DATA_W-1:0]      o_wram_wdata,
    output logic         [   WRAM_DATA_W-1:0]      o_wram_wmask,
    input  logic                                   i_wram_gnt,
    input  logic         [   WRAM_DATA_W-1:0]      i_wram_rdata,
    output logic         [         OUT_W-1:0]      o_out,
    output logic                                   o_fsm_err,
    output logic                                   o_clk_req
);

  typedef enum int unsigned {
    T_IDLE       = 0,
    T_DRAW       = 1,
    T_DRAW_WRITE = 2,
    T_LANE_READ  = 3,
    T_LANE_LOAD  = 4,
    T_LANE_SEND  = 5,
    T_OUTPUT     = 6,
    T_ZERO       = 7,
    T_RUN        = 8
  } top_state_e;
  localparam int unsigned NUM_T = 9;
  localparam logic [NUM_T-1:0] FSM_IDLE = NUM_T'(1) << T_IDLE;
  localparam logic [NUM_T-1:0] FSM_DRAW = NUM_T'(1) << T_DRAW;
  localparam logic [NUM_T-1:0] FSM_DRAW_WRITE = NUM_T'(1) << T_DRAW_WRITE;
  localparam logic [NUM_T-1:0] FSM_LANE_READ = NUM_T'(1) << T_LANE_READ;
  localparam logic [NUM_T-1:0] FSM_LANE_LOAD = NUM_T'(1) << T_LANE_LOAD;
  localparam logic [NUM_T-1:0] FSM_LANE_SEND = NUM_T'(1) << T_LANE_SEND;
  localparam logic [NUM_T-1:0] FSM_OUTPUT = NUM_T'(1) << T_OUTPUT;
  localparam logic [NUM_T-1:0] FSM_ZERO = NUM_T'(1) << T_ZERO;
  localparam logic [NUM_T-1:0] FSM_RUN = NUM_T'(1) << T_RUN;

  localparam int unsigned DRAW_W = $clog2(ATTEST_SIGN_WORDS);
  localparam int unsigned LANE_INDEX_W = 4;
  localparam int unsigned OFFSET_W = 3;
  localparam int unsigned LABEL_LANES = LABEL_W / LANE_W;
  localparam int unsigned BYTES = LANE_W / 8;
  // Rows 6 and 7 of a 384-bit hash output are zero
  localparam logic [OFFSET_W-1:0] XOF_ZERO_ROW = OFFSET_W'(XOF_LANES);
  localparam logic [OFFSET_W-1:0] LAST_ROW = '1;

  logic [NUM_T-1:0] fsm_r;
  logic [NUM_T-1:0] fsm_nxt;
  logic wipe;

  logic sign_r;
  logic sign_nxt;
  pka_hash_e hash_r;
  pka_hash_e hash_nxt;
  logic [DRAW_W-1:0] draw_r;
  logic [DRAW_W-1:0] draw_nxt;
  logic [31:0] word_r;
  logic [31:0] word_nxt;
  logic [LANE_INDEX_W-1:0] lane_index_r;
  logic [LANE_INDEX_W-1:0] lane_index_nxt;
  logic [LANE_W-1:0] lane_r;
  logic [LANE_W-1:0] lane_nxt;
  logic lane_valid_r;
  logic lane_valid_nxt;
  logic lane_last_r;
  logic lane_last_nxt;
  logic out_valid_r;
  logic out_valid_nxt;
  logic [LANE_W-1:0] out_lane_r;
  logic [LANE_W-1:0] out_lane_nxt;
  logic [OFFSET_W-1:0] out_index_r;
  logic [OFFSET_W-1:0] out_index_nxt;
  logic [OUT_W-1:0] out_r;
  logic [OUT_W-1:0] out_nxt;
  logic retry_r;
  logic retry_nxt;
  unit_status_e status_r;
  unit_status_e status_nxt;
  logic done_r;
  logic done_nxt;
  logic [NUM_PKA_CHECKS-1:0][1:0] code_r;
  logic [NUM_PKA_CHECKS-1:0][1:0] code_nxt;

  // Step decode
  logic draw_last;
  logic [ELEMENT_W-1:0] draw_element;
  logic [ROW_INDEX_W-1:0] draw_row;
  logic xof;
  logic [LANE_INDEX_W-1:0] lane_count;
  logic lane_from_ram;
  logic [WRAM_ADDR_W-1:0] lane_addr;
  logic [LANE_W-1:0] lane_value;
  logic lane_pop;
  logic [OFFSET_W-1:0] out_lanes;
  logic [ELEMENT_W-1:0] hash_element;
  logic [OFFSET_W-1:0] out_row;
  logic out_write;
  logic out_last;
  logic all_good;

  // Sequencer, program table and ALU
  logic seq_start;
  logic seq_end;
  logic seq_busy;
  logic seq_fsm_err;
  logic [PC_W-1:0] pc;
  pka_instr_t rom_instr;
  // The sequencer alone uses the element fields of the held instruction
  /* verilator lint_off UNUSEDSIGNAL */
  pka_instr_t instr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic seq_req;
  logic seq_we;
  logic [WRAM_ADDR_W-1:0] seq_addr;
  logic alu_load;
  logic [LOAD_INDEX_W-1:0] alu_load_index;
  logic alu_exec;
  logic [STEP_COUNT_W-1:0] alu_count;
  logic alu_take;
  logic alu_record;
  logic alu_store;
  logic [STORE_INDEX_W-1:0] alu_store_index;
  logic code_write;
  logic retry_test;
  logic out_load;
  logic [WRAM_DATA_W-1:0] alu_row;
  logic alu_equal;
  logic alu_zero;
  logic [OUT_W-1:0] alu_result;
  logic alu_empty;
  logic alu_clear;
  logic code_good;

  function automatic logic [LANE_W-1:0] byte_swap(input logic [LANE_W-1:0] value);
    logic [LANE_W-1:0] swapped;
    for (int unsigned index = 0; index < BYTES; index++) begin
      swapped[8*index+:8] = value[8*(BYTES-1-index)+:8];
    end
    return swapped;
  endfunction

  assign wipe = i_clear || i_zeroize;

  igp_flop #(
      .WIDTH      (NUM_T),
      .RESET_VALUE(FSM_IDLE)
  ) u_fsm (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (fsm_nxt),
      .o_q    (fsm_r)
  );

  // Entropy words: m, lambda, rho, then the nonce entropy, beta_1 and beta_2, two
  // words a row, word 0 in the low half
  always_comb begin
    if (draw_r < DRAW_W'(2)) begin
      draw_element = EL_M;
      draw_row = '0;
    end else if (draw_r < DRAW_W'(10)) begin
      draw_element = EL_L;
      draw_row = ROW_INDEX_W'((draw_r - DRAW_W'(2)) >> 1);
    end else if (draw_r < DRAW_W'(12)) begin
      draw_element = EL_RHO;
      draw_row = '0;
    end else if (draw_r < DRAW_W'(20)) begin
      draw_element = EL_NONCE;
      draw_row = ROW_INDEX_W'((draw_r - DRAW_W'(12)) >> 1);
    end else if (draw_r < DRAW_W'(28)) begin
      draw_element = EL_B1;
      draw_row = ROW_INDEX_W'((draw_r - DRAW_W'(20)) >> 1);
    end else begin
      draw_element = EL_B2;
      draw_row = ROW_INDEX_W'((draw_r - DRAW_W'(28)) >> 1);
    end
  end
  assign draw_last = (draw_r == (sign_r ? DRAW_W'(ATTEST_SIGN_WORDS - 1) :
      DRAW_W'(ATTEST_KEY_WORDS - 1)));

  // Lanes of each hash: label tails of 4 lanes, M || label of 8, and the nonce tail of
  // 12 (label, e bytes from the e rows in reverse byte order, nonce entropy rows)
  assign xof = (hash_r == PH_D1) || (hash_r == PH_D2) || (hash_r == PH_K1) || (hash_r == PH_K2);
  always_comb begin
    case (hash_r)
      PH_D1, PH_D2: lane_count = LANE_INDEX_W'(LABEL_LANES);
      PH_K1, PH_K2: lane_count = LANE_INDEX_W'(3 * LABEL_LANES);
      default:      lane_count = LANE_INDEX_W'(2 * LABEL_LANES);
    endcase
  end
  assign lane_from_ram = ((hash_r == PH_K1) || (hash_r == PH_K2)) &&
      (lane_index_r >= LANE_INDEX_W'(LABEL_LANES));
  assign lane_addr = (lane_index_r < LANE_INDEX_W'(2 * LABEL_LANES)) ?
      {EL_E, ROW_INDEX_W'(LABEL_LANES - 1) - lane_index_r[ROW_INDEX_W-1:0]} :
      {EL_NONCE, lane_index_r[ROW_INDEX_W-1:0]};

  always_comb begin
    lane_value = '0;
    case (hash_r)
      PH_D1, PH_D2: lane_value = ATTEST_KEY_LABEL[LANE_W*lane_index_r[ROW_INDEX_W-1:0]+:LANE_W];
      PH_K1, PH_K2: begin
        if (lane_index_r < LANE_INDEX_W'(LABEL_LANES)) begin
          lane_value = ATTEST_NONCE_LABEL[LANE_W*lane_index_r[ROW_INDEX_W-1:0]+:LANE_W];
        end else if (lane_index_r < LANE_INDEX_W'(2 * LABEL_LANES)) begin
          lane_value = byte_swap(i_wram_rdata);
        end else begin
          lane_value = i_wram_rdata;
        end
      end
      default: begin
        if (lane_index_r < LANE_INDEX_W'(LABEL_LANES)) begin
          lane_value = i_measure[LANE_W*lane_index_r[ROW_INDEX_W-1:0]+:LANE_W];
        end else begin
          lane_value = i_label[LANE_W*lane_index_r[ROW_INDEX_W-1:0]+:LANE_W];
        end
      end
    endcase
  end
  assign lane_pop  = lane_valid_r && i_lane_ready;

  // Output lanes: 6 of a SHAKE256 output, 4 of a SHA3-256 one. Lane j holds bytes
  // 8j to 8j + 7 of the big-endian integer, so it goes to row 5 - j (or 3 - j),
  // byte-reversed.
  assign out_lanes = xof ? OFFSET_W'(XOF_LANES) : OFFSET_W'(HASH_LANES);
  always_comb begin
    case (hash_r)
      PH_D1:   hash_element = EL_CD1;
      PH_D2:   hash_element = EL_CD2;
      PH_K1:   hash_element = EL_CK1;
      PH_K2:   hash_element = EL_CK2;
      default: hash_element = EL_E;
    endcase
  end
  assign out_row   = out_lanes - 1'b1 - out_index_r;
  assign out_write = fsm_r[T_OUTPUT] && out_valid_r && (hash_r != PH_MEASURE);
  assign out_last  = out_valid_r && (out_index_r == out_lanes - 1'b1);

  // Step control
  always_comb begin
    fsm_nxt = fsm_r;
    sign_nxt = sign_r;
    hash_nxt = hash_r;
    draw_nxt = draw_r;
    word_nxt = word_r;
    lane_index_nxt = lane_index_r;
    lane_nxt = lane_r;
    lane_valid_nxt = lane_valid_r;
    lane_last_nxt = lane_last_r;
    out_valid_nxt = 1'b0;
    out_lane_nxt = '0;
    out_index_nxt = out_index_r;
    done_nxt = 1'b0;
    seq_start = 1'b0;

    if (fsm_r[T_IDLE] && i_start) begin
      sign_nxt = i_sign;
      hash_nxt = i_hash;
      draw_nxt = '0;
      lane_index_nxt = '0;
      out_index_nxt = '0;
      case (i_step)
        PKA_DRAW: fsm_nxt = FSM_DRAW;
        PKA_HASH: fsm_nxt = FSM_LANE_READ;
        PKA_RUN: begin
          fsm_nxt   = FSM_RUN;
          seq_start = 1'b1;
        end
        default: begin
        end
      endcase
    end

    // Draw a word, then write it into its half row
    if (fsm_r[T_DRAW] && i_ent_ack) begin
      word_nxt = i_ent_data;
      fsm_nxt  = FSM_DRAW_WRITE;
    end
    if (fsm_r[T_DRAW_WRITE]) begin
      word_nxt = '0;
      draw_nxt = draw_r + 1'b1;
      fsm_nxt  = FSM_DRAW;
      if (draw_last) begin
        draw_nxt = '0;
        fsm_nxt  = FSM_IDLE;
        done_nxt = 1'b1;
      end
    end

    // Source the lanes, each read from the work RAM or taken from the ports
    if (fsm_r[T_LANE_READ]) begin
      fsm_nxt = FSM_LANE_LOAD;
    end
    if (fsm_r[T_LANE_LOAD]) begin
      lane_nxt = lane_value;
      lane_valid_nxt = 1'b1;
      lane_last_nxt = (lane_index_r == lane_count - 1'b1);
      fsm_nxt = FSM_LANE_SEND;
    end
    if (fsm_r[T_LANE_SEND] && lane_pop) begin
      lane_nxt = '0;
      lane_valid_nxt = 1'b0;
      lane_last_nxt = 1'b0;
      lane_index_nxt = lane_index_r + 1'b1;
      fsm_nxt = FSM_LANE_READ;
      if (lane_last_r) begin
        lane_index_nxt = '0;
        fsm_nxt = FSM_OUTPUT;
      end
    end

    // Join the shares of each output lane, then write it or pass it on
    if (fsm_r[T_OUTPUT]) begin
      if (i_out_valid) begin
        out_valid_nxt = 1'b1;
        out_lane_nxt  = i_out_a ^ i_out_b;
      end
      if (out_valid_r) begin
        out_index_nxt = out_index_r + 1'b1;
      end
      if (out_last) begin
        out_index_nxt = xof ? XOF_ZERO_ROW : '0;
        fsm_nxt = xof ? FSM_ZERO : FSM_IDLE;
        done_nxt = !xof;
      end
    end
    if (fsm_r[T_ZERO]) begin
      out_index_nxt = out_index_r + 1'b1;
      if (out_index_r == LAST_ROW) begin
        out_index_nxt = '0;
        fsm_nxt = FSM_IDLE;
        done_nxt = 1'b1;
      end
    end

    // Run the program
    if (fsm_r[T_RUN] && seq_end) begin
      fsm_nxt  = FSM_IDLE;
      done_nxt = 1'b1;
    end

    if (wipe) begin
      fsm_nxt = FSM_IDLE;
      sign_nxt = 1'b0;
      hash_nxt = PH_D1;
      draw_nxt = '0;
      word_nxt = '0;
      lane_index_nxt = '0;
      lane_nxt = '0;
      lane_valid_nxt = 1'b0;
      lane_last_nxt = 1'b0;
      out_valid_nxt = 1'b0;
      out_lane_nxt = '0;
      out_index_nxt = '0;
      done_nxt = 1'b0;
      seq_start = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sign_r <= 1'b0;
      hash_r <= PH_D1;
      draw_r <= '0;
      word_r <= '0;
      lane_index_r <= '0;
      lane_r <= '0;
      lane_valid_r <= 1'b0;
      lane_last_r <= 1'b0;
      out_valid_r <= 1'b0;
      out_lane_r <= '0;
      out_index_r <= '0;
      done_r <= 1'b0;
    end else begin
      sign_r <= sign_nxt;
      hash_r <= hash_nxt;
      draw_r <= draw_nxt;
      word_r <= word_nxt;
      lane_index_r <= lane_index_nxt;
      lane_r <= lane_nxt;
      lane_valid_r <= lane_valid_nxt;
      lane_last_r <= lane_last_nxt;
      out_valid_r <= out_valid_nxt;
      out_lane_r <= out_lane_nxt;
      out_index_r <= out_index_nxt;
      done_r <= done_nxt;
    end
  end

  // Program table and sequencer
  igp_pka_rom u_rom (
      .i_pc   (pc),
      .o_instr(rom_instr)
  );

  igp_pka_seq #(
      .LADDER_COUNT(LADDER_COUNT),
      .EXP_COUNT   (EXP_COUNT)
  ) u_seq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (wipe),
      .i_start      (seq_start),
      .i_sign       (i_sign),
      .o_end        (seq_end),
      .o_busy       (seq_busy),
      .o_pc         (pc),
      .i_instr      (rom_instr),
      .o_ram_req    (seq_req),
      .o_ram_we     (seq_we),
      .o_ram_addr   (seq_addr),
      .o_instr      (instr),
      .o_load       (alu_load),
      .o_load_index (alu_load_index),
      .o_exec       (alu_exec),
      .o_count      (alu_count),
      .o_take       (alu_take),
      .o_record     (alu_record),
      .o_store      (alu_store),
      .o_store_index(alu_store_index),
      .o_code_write (code_write),
      .o_retry_test (retry_test),
      .o_out_load   (out_load),
      .o_fsm_err    (seq_fsm_err)
  );

  // The program end clears the ALU with the sequencer
  assign alu_clear = wipe || seq_end;

  igp_pka_alu u_alu (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (alu_clear),
      .i_op         (instr.op),
      .i_modulus    (instr.modulus),
      .i_less       (instr.less),
      .i_aux        (instr.aux),
      .i_load       (alu_load),
      .i_load_index (alu_load_index),
      .i_row        (i_wram_rdata),
      .i_exec       (alu_exec),
      .i_count      (alu_count),
      .i_take       (alu_take),
      .i_record     (alu_record),
      .i_store      (alu_store),
      .i_store_index(alu_store_index),
      .o_row        (alu_row),
      .o_equal      (alu_equal),
      .o_zero       (alu_zero),
      .i_out        (out_r),
      .o_result     (alu_result),
      .o_empty      (alu_empty)
  );

  // Check codes: a compare, a nonzero test or a set. A merged check stays bad once bad.
  always_comb begin
    case (instr.op)
      PO_CMP:  code_good = alu_equal;
      PO_TST:  code_good = !alu_zero;
      default: code_good = (instr.op == PO_CODE);
    endcase
  end

  always_comb begin
    code_nxt = code_r;
    for (int unsigned check = 0; check < NUM_PKA_CHECKS; check++) begin
      if (code_write && (instr.aux == ELEMENT_W'(check))) begin
        if (code_good && (!instr.merge || (code_r[check] == CODE_GOOD))) begin
          code_nxt[check] = CODE_GOOD;
        end else begin
          code_nxt[check] = CODE_BAD;
        end
      end
    end
    if (wipe || seq_start) begin
      code_nxt = {NUM_PKA_CHECKS{CODE_BAD}};
    end
  end

  for (genvar check = 0; check < NUM_PKA_CHECKS; check++) begin : g_code
    igp_flop #(
        .WIDTH      (2),
        .RESET_VALUE(CODE_BAD)
    ) u_code (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (code_nxt[check]),
        .o_q    (code_r[check])
    );
  end

  // Retry flag, and the status taken with the program end
  always_comb begin
    all_good = 1'b1;
    for (int unsigned check = 0; check < NUM_PKA_CHECKS; check++) begin
      all_good = all_good && (code_r[check] == CODE_GOOD);
    end
  end

  always_comb begin
    retry_nxt  = retry_r || (retry_test && alu_zero);
    status_nxt = status_r;
    if (seq_end) begin
      retry_nxt  = 1'b0;
      status_nxt = !all_good ? UNIT_CHECK : retry_r ? UNIT_RETRY : UNIT_OK;
    end
    if (wipe || seq_start) begin
      retry_nxt  = 1'b0;
      status_nxt = UNIT_CHECK;
    end
  end

  // Output register, loaded from the ALU operands and nothing else
  always_comb begin
    out_nxt = out_r;
    if (out_load) begin
      out_nxt = alu_result;
    end
    if (wipe) begin
      out_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retry_r <= 1'b0;
      status_r <= UNIT_CHECK;
      out_r <= '0;
    end else begin
      retry_r <= retry_nxt;
      status_r <= status_nxt;
      out_r <= out_nxt;
    end
  end

  // Work RAM port
  always_comb begin
    o_wram_req = 1'b0;
    o_wram_we = 1'b0;
    o_wram_addr = '0;
    o_wram_wdata = '0;
    o_wram_wmask = '1;
    if (fsm_r[T_DRAW_WRITE]) begin
      o_wram_req = 1'b1;
      o_wram_we = 1'b1;
      o_wram_addr = {draw_element, draw_row};
      o_wram_wdata = {word_r, word_r};
      o_wram_wmask = draw_r[0] ? {32'hffff_ffff, 32'h0} : {32'h0, 32'hffff_ffff};
    end
    if (fsm_r[T_LANE_READ] && lane_from_ram) begin
      o_wram_req  = 1'b1;
      o_wram_addr = lane_addr;
    end
    if (out_write) begin
      o_wram_req = 1'b1;
      o_wram_we = 1'b1;
      o_wram_addr = {hash_element, ROW_INDEX_W'(0)} + WRAM_ADDR_W'(out_row);
      o_wram_wdata = byte_swap(out_lane_r);
    end
    if (fsm_r[T_ZERO]) begin
      o_wram_req  = 1'b1;
      o_wram_we   = 1'b1;
      o_wram_addr = {hash_element, ROW_INDEX_W'(0)} + WRAM_ADDR_W'(out_index_r);
    end
    if (fsm_r[T_RUN]) begin
      o_wram_req = seq_req;
      o_wram_we = seq_we;
      o_wram_addr = seq_addr;
      o_wram_wdata = seq_we ? alu_row : '0;
    end
  end

  // Outputs
  assign o_done = done_r;
  assign o_status = status_r;
  assign o_codes = code_r;
  assign o_busy = !fsm_r[T_IDLE] || done_r;
  assign o_lane_valid = lane_valid_r;
  assign o_lane = lane_r;
  assign o_lane_last = lane_valid_r && lane_last_r;
  assign o_measure_valid = fsm_r[T_OUTPUT] && out_valid_r && (hash_r == PH_MEASURE);
  assign o_measure_lane = o_measure_valid ? out_lane_r : '0;
  assign o_ent_req = fsm_r[T_DRAW];
  assign o_out = out_r;
  assign o_fsm_err = !$onehot(fsm_r) || seq_fsm_err;
  assign o_clk_req = !fsm_r[T_IDLE] || done_r || seq_busy;

`ifndef SYNTHESIS
  // Antecedents that span an edge also check the reset, because a reset held low for one
  // edge only has risen again before the assertions run at that edge
  logic engine_empty;

  assign engine_empty = alu_empty && (word_r == '0) && (lane_r == '0) && !lane_valid_r &&
      (out_lane_r == '0) && !out_valid_r && !retry_r && !seq_busy;

  // Steps start from idle, and each ends with one done pulse
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> fsm_r[T_IDLE]);
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_done |=> !o_done);

  // The work RAM grants the engine at once. A request in the cycle of a clear or a
  // zeroize, which the RAM may refuse for its own wipe, is dropped with the step.
  a_wram_gnt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || wipe) o_wram_req |-> i_wram_gnt);

  // A lane is held until the Keccak unit takes it
  a_lane_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || wipe)
      i_rst_n && !wipe && o_lane_valid && !i_lane_ready |=> o_lane_valid && $stable(
      o_lane
  ) && $stable(
      o_lane_last
  ));

  // Output lanes come only after the last lane, and entropy only in the draw
  a_out_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || wipe) i_out_valid |-> fsm_r[T_OUTPUT]);
  a_ent_draw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ent_req |-> fsm_r[T_DRAW]);

  // Every step leaves every register but the output register, the codes and the
  // status empty when it is done
  a_done_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> engine_empty);

  // The output register changes only by a program load or a clear
  a_out_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !$stable(
      out_r
  ) && $past(
      i_rst_n
  ) |-> $past(
      out_load || wipe
  ));

  // Codes change only while the program runs, or to bad on a clear
  a_codes_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !$stable(
      code_r
  ) && $past(
      i_rst_n
  ) |-> $past(
      fsm_r[T_RUN] || wipe || seq_start
  ));

  // A clear or zeroize empties the engine in one cycle
  a_wipe_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && wipe |=> engine_empty && (out_r == '0) && fsm_r[T_IDLE]);
`endif

endmodule
