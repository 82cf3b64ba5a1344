// Igil-PUF encoder

module igp_encoder
  import igp_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_clear,
    input  logic                           i_start,
    input  encoder_op_e                    i_op,
    output logic                           o_busy,
    output logic                           o_done,
    output logic                           o_ent_req,
    input  logic                           i_ent_ack,
    input  logic        [            31:0] i_ent_data,
    input  logic        [ SYM_INDEX_W-1:0] i_cw_index,
    output logic        [        RM_N-1:0] o_cw_bits,
    output logic                           o_ram_req,
    output logic                           o_ram_we,
    output logic        [ WRAM_ADDR_W-1:0] o_ram_addr,
    output logic        [ WRAM_DATA_W-1:0] o_ram_wdata,
    output logic        [ WRAM_DATA_W-1:0] o_ram_wmask,
    input  logic                           i_ram_gnt,
    input  logic        [ WRAM_DATA_W-1:0] i_ram_rdata,
    output logic                           o_feed_valid,
    output logic        [        RM_N-1:0] o_feed_y,
    output logic        [CLASS_W*RM_N-1:0] o_feed_cls,
    output logic        [ SYM_INDEX_W-1:0] o_feed_index,
    input  logic                           i_feed_ready,
    output logic        [ SYM_INDEX_W-1:0] o_cand_index,
    input  logic        [        GF_M-1:0] i_cand_symbol,
    output logic                           o_cand_read,
    output logic                           o_lane_valid,
    output logic        [      LANE_W-1:0] o_lane_a,
    output logic        [      LANE_W-1:0] o_lane_b,
    output logic                           o_lane_last,
    input  logic                           i_lane_ready,
    input  logic        [   REFRESH_W-1:0] i_refresh,
    input  logic                           i_refresh_valid,
    output logic                           o_fsm_err
);

  // Control states, one-hot
  typedef enum int unsigned {
    S_IDLE      = 0,
    S_DRAW      = 1,
    S_FEED_READ = 2,
    S_FEED_OUT  = 3,
    S_REBUILD   = 4,
    S_DONE      = 5
  } state_index_e;
  localparam int unsigned NUM_STATES = 6;

  localparam logic [NUM_STATES-1:0] FSM_IDLE = NUM_STATES'(1) << S_IDLE;
  localparam logic [NUM_STATES-1:0] FSM_DRAW = NUM_STATES'(1) << S_DRAW;
  localparam logic [NUM_STATES-1:0] FSM_FEED_READ = NUM_STATES'(1) << S_FEED_READ;
  localparam logic [NUM_STATES-1:0] FSM_FEED_OUT = NUM_STATES'(1) << S_FEED_OUT;
  localparam logic [NUM_STATES-1:0] FSM_REBUILD = NUM_STATES'(1) << S_REBUILD;
  localparam logic [NUM_STATES-1:0] FSM_DONE = NUM_STATES'(1) << S_DONE;

  // Feed read steps per symbol: share A from step 0, then offset, class and share B
  localparam int unsigned STEP_W = 4;
  localparam logic [STEP_W-1:0] STEP_OFFSET = 4'd2;
  localparam logic [STEP_W-1:0] STEP_CLASS = 4'd4;
  localparam logic [STEP_W-1:0] STEP_SHARE_B = 4'd8;
  localparam logic [STEP_W-1:0] FEED_STEPS = 4'd10;
  localparam int unsigned CLASS_ROWS = 4;

  localparam int unsigned WORD_COUNT_W = $clog2(MSG_WORDS);
  localparam logic [SYM_INDEX_W-1:0] LAST_SYM = SYM_INDEX_W'(RS_N - 1);

  // Response lanes of the rebuild, two per symbol
  localparam int unsigned RESPONSE_LANES = 2 * RS_N;
  localparam int unsigned LANE_INDEX_W = $clog2(RESPONSE_LANES);
  localparam logic [LANE_INDEX_W-1:0] LAST_LANE = LANE_INDEX_W'(RESPONSE_LANES - 1);

  // Offset rows waiting for the lane register, enough to cover a read in flight
  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned SKID_PTR_W = $clog2(SKID_DEPTH);
  localparam int unsigned SKID_COUNT_W = $clog2(SKID_DEPTH + 1);

  localparam int unsigned HALF_W = RM_N / 2;

  logic [NUM_STATES-1:0] fsm_r;
  logic [NUM_STATES-1:0] fsm_nxt;

  logic [WORD_COUNT_W-1:0] word_count_r;
  logic [WORD_COUNT_W-1:0] word_count_nxt;
  logic [SYM_INDEX_W-1:0] sym_r;
  logic [SYM_INDEX_W-1:0] sym_nxt;
  logic [STEP_W-1:0] issue_step_r;
  logic [STEP_W-1:0] issue_step_nxt;
  logic return_valid_r;
  logic return_valid_nxt;
  logic [STEP_W-1:0] return_step_r;
  logic [STEP_W-1:0] return_step_nxt;
  logic half_r;
  logic half_nxt;

  logic [RM_N-1:0] y_r;
  logic [RM_N-1:0] y_nxt;
  logic [CLASS_W*RM_N-1:0] cls_r;
  logic [CLASS_W*RM_N-1:0] cls_nxt;

  logic [GF_M-1:0] cand_r;
  logic [GF_M-1:0] cand_nxt;

  // Rebuild skid buffer: offset row and decoded symbol of each returned lane
  logic [SKID_DEPTH-1:0][LANE_W-1:0] skid_offset_r;
  logic [SKID_DEPTH-1:0][LANE_W-1:0] skid_offset_nxt;
  logic [SKID_DEPTH-1:0][GF_M-1:0] skid_symbol_r;
  logic [SKID_DEPTH-1:0][GF_M-1:0] skid_symbol_nxt;
  logic [SKID_PTR_W-1:0] skid_wr_r;
  logic [SKID_PTR_W-1:0] skid_wr_nxt;
  logic [SKID_PTR_W-1:0] skid_rd_r;
  logic [SKID_PTR_W-1:0] skid_rd_nxt;
  logic [SKID_COUNT_W-1:0] skid_count_r;
  logic [SKID_COUNT_W-1:0] skid_count_nxt;

  // Lane registers, each share refreshed as it is loaded
  logic [LANE_W-1:0] lane_a_r;
  logic [LANE_W-1:0] lane_a_nxt;
  logic [LANE_W-1:0] lane_b_r;
  logic [LANE_W-1:0] lane_b_nxt;
  logic lane_valid_r;
  logic lane_valid_nxt;
  logic lane_last_r;
  logic lane_last_nxt;
  logic [LANE_INDEX_W-1:0] load_lane_r;
  logic [LANE_INDEX_W-1:0] load_lane_nxt;

  logic [RS_N-1:0][GF_M-1:0] codeword;
  logic rs_init;
  logic rs_word_valid;

  logic [SYM_INDEX_W-1:0] mask_index;
  logic [GF_M-1:0] mask_symbol;
  logic [RM_N-1:0] mask_bits;
  logic [GF_M-1:0] cw_symbol;
  logic [GF_M-1:0] return_symbol;
  logic [GF_M-1:0] load_symbol;
  logic [LANE_W-1:0] load_offset;
  logic [RM_N-1:0] rebuild_bits;
  logic [LANE_W-1:0] share_a;
  logic [LANE_W-1:0] share_b;

  logic start;
  logic feed_read;
  logic feed_take;
  logic rebuild_read;
  logic rebuild_return;
  logic skid_empty;
  logic skid_push;
  logic skid_pop;
  logic lane_load;
  logic lane_pop;
  logic [WRAM_ADDR_W-1:0] sym_row2;
  logic [WRAM_ADDR_W-1:0] sym_row6;
  logic [WRAM_ADDR_W-1:0] feed_addr;
  logic [WRAM_ADDR_W-1:0] rebuild_addr;

  // Control state flops
  igp_flop #(
      .WIDTH      (NUM_STATES),
      .RESET_VALUE(FSM_IDLE)
  ) u_fsm (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (fsm_nxt),
      .o_q    (fsm_r)
  );

  assign start = fsm_r[S_IDLE] && i_start;

  // Codeword register and RS parity
  assign rs_init = start && (i_op == ENC_DRAW);
  assign rs_word_valid = fsm_r[S_DRAW] && i_ent_ack;

  igp_rs_enc u_rs_enc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_clear),
      .i_init      (rs_init),
      .i_word_valid(rs_word_valid),
      .i_word      (i_ent_data),
      .o_codeword  (codeword)
  );

  // Codeword port for the enrollment engine
  assign cw_symbol = (i_cw_index < SYM_INDEX_W'(RS_N)) ? codeword[i_cw_index] : '0;

  igp_rm_enc u_cw_rm (
      .i_symbol(cw_symbol),
      .o_bits  (o_cw_bits)
  );

  // Mask codeword of the feed symbol or of the lane being loaded
  assign mask_index  = fsm_r[S_REBUILD] ? load_lane_r[LANE_INDEX_W-1:1] : sym_r;
  assign mask_symbol = (mask_index < SYM_INDEX_W'(RS_N)) ? codeword[mask_index] : '0;

  igp_rm_enc u_mask_rm (
      .i_symbol(mask_symbol),
      .o_bits  (mask_bits)
  );

  // Decoded symbol, sampled with the low offset row and kept for the high one
  assign return_symbol = return_step_r[0] ? cand_r : i_cand_symbol;

  // Next lane to load, from the skid buffer or straight from the read return
  assign skid_empty = (skid_count_r == '0);
  assign load_symbol = skid_empty ? return_symbol : skid_symbol_r[skid_rd_r];
  assign load_offset = skid_empty ? i_ram_rdata : skid_offset_r[skid_rd_r];

  igp_rm_enc u_rebuild_rm (
      .i_symbol(load_symbol),
      .o_bits  (rebuild_bits)
  );

  // Row addresses of the current symbol
  assign sym_row2 = WRAM_ADDR_W'(sym_r) << 1;
  assign sym_row6 = WRAM_ADDR_W'(REC_SYM_ROW0) + (WRAM_ADDR_W'(sym_r) << 2) + sym_row2;

  always_comb begin
    if (issue_step_r < STEP_OFFSET) begin
      feed_addr = WRAM_ADDR_W'(SHARE_A_ROW0) + sym_row2 + WRAM_ADDR_W'(issue_step_r[0]);
    end else if (issue_step_r < STEP_SHARE_B) begin
      feed_addr = sym_row6 + WRAM_ADDR_W'(issue_step_r - STEP_OFFSET);
    end else begin
      feed_addr = WRAM_ADDR_W'(SHARE_B_ROW0) + sym_row2 + WRAM_ADDR_W'(issue_step_r[0]);
    end
  end

  assign rebuild_addr = sym_row6 + WRAM_ADDR_W'(half_r);

  // Work RAM reads, the encoder never writes
  assign feed_read = fsm_r[S_FEED_READ] && (issue_step_r < FEED_STEPS);
  assign rebuild_read = fsm_r[S_REBUILD] && (sym_r <= LAST_SYM) &&
      ((skid_count_r + SKID_COUNT_W'(return_valid_r)) < SKID_COUNT_W'(SKID_DEPTH));

  assign o_ram_req = feed_read || rebuild_read;
  assign o_ram_we = 1'b0;
  assign o_ram_addr = fsm_r[S_REBUILD] ? rebuild_addr : feed_addr;
  assign o_ram_wdata = '0;
  assign o_ram_wmask = '0;

  // Lane shares of the rebuild: A from the decoded symbol and the offset, B from the mask
  assign share_a = load_lane_r[0] ? (rebuild_bits[RM_N-1:HALF_W] ^ load_offset) :
      (rebuild_bits[HALF_W-1:0] ^ load_offset);
  assign share_b = load_lane_r[0] ? mask_bits[RM_N-1:HALF_W] : mask_bits[HALF_W-1:0];

  // Load the lane register when it empties, only with a fresh refresh word
  assign rebuild_return = fsm_r[S_REBUILD] && return_valid_r;
  assign lane_pop = lane_valid_r && i_lane_ready;
  assign lane_load = fsm_r[S_REBUILD] && (!lane_valid_r || lane_pop) &&
      (!skid_empty || rebuild_return) && i_refresh_valid;
  assign skid_pop = lane_load && !skid_empty;
  assign skid_push = rebuild_return && !(lane_load && skid_empty);

  assign o_lane_valid = lane_valid_r;
  assign o_lane_a = lane_a_r;
  assign o_lane_b = lane_b_r;
  assign o_lane_last = lane_last_r;

  assign feed_take = fsm_r[S_FEED_OUT] && i_feed_ready;

  // Next state and datapath
  always_comb begin
    fsm_nxt = fsm_r;
    word_count_nxt = word_count_r;
    sym_nxt = sym_r;
    issue_step_nxt = issue_step_r;
    return_valid_nxt = 1'b0;
    return_step_nxt = return_step_r;
    half_nxt = half_r;
    y_nxt = y_r;
    cls_nxt = cls_r;
    cand_nxt = cand_r;
    skid_offset_nxt = skid_offset_r;
    skid_symbol_nxt = skid_symbol_r;
    skid_wr_nxt = skid_wr_r;
    skid_rd_nxt = skid_rd_r;
    skid_count_nxt = skid_count_r;
    lane_a_nxt = lane_a_r;
    lane_b_nxt = lane_b_r;
    lane_valid_nxt = lane_valid_r;
    lane_last_nxt = lane_last_r;
    load_lane_nxt = load_lane_r;

    // Start an operation
    if (start) begin
      sym_nxt = '0;
      issue_step_nxt = '0;
      half_nxt = 1'b0;
      word_count_nxt = '0;
      load_lane_nxt = '0;
      lane_valid_nxt = 1'b0;
      lane_last_nxt = 1'b0;
      case (i_op)
        ENC_DRAW: fsm_nxt = FSM_DRAW;
        ENC_FEED: fsm_nxt = FSM_FEED_READ;
        ENC_REBUILD: fsm_nxt = FSM_REBUILD;
        default: fsm_nxt = FSM_DONE;
      endcase
    end

    // Draw the message words
    if (rs_word_valid) begin
      word_count_nxt = word_count_r + 1'b1;
      if (word_count_r == WORD_COUNT_W'(MSG_WORDS - 1)) begin
        fsm_nxt = FSM_DONE;
      end
    end

    // Issue the feed reads of one symbol
    if (feed_read && i_ram_gnt) begin
      return_valid_nxt = 1'b1;
      return_step_nxt  = issue_step_r;
      issue_step_nxt   = issue_step_r + 1'b1;
    end

    // Combine the returned rows: A, then h, then the mask codeword, then B
    if (fsm_r[S_FEED_READ] && return_valid_r) begin
      if (return_step_r < STEP_OFFSET) begin
        if (return_step_r[0]) begin
          y_nxt[RM_N-1:HALF_W] = i_ram_rdata;
        end else begin
          y_nxt[HALF_W-1:0] = i_ram_rdata;
        end
      end else if (return_step_r < STEP_CLASS) begin
        if (return_step_r[0]) begin
          y_nxt[RM_N-1:HALF_W] = y_r[RM_N-1:HALF_W] ^ i_ram_rdata;
        end else begin
          y_nxt[HALF_W-1:0] = y_r[HALF_W-1:0] ^ i_ram_rdata;
        end
      end else if (return_step_r < STEP_SHARE_B) begin
        for (int unsigned q = 0; q < CLASS_ROWS; q++) begin
          if (return_step_r == STEP_CLASS + STEP_W'(q)) begin
            cls_nxt[WRAM_DATA_W*q+:WRAM_DATA_W] = i_ram_rdata;
          end
        end
        if (return_step_r == STEP_CLASS) begin
          y_nxt = y_r ^ mask_bits;
        end
      end else begin
        if (return_step_r[0]) begin
          y_nxt[RM_N-1:HALF_W] = y_r[RM_N-1:HALF_W] ^ i_ram_rdata;
          fsm_nxt = FSM_FEED_OUT;
        end else begin
          y_nxt[HALF_W-1:0] = y_r[HALF_W-1:0] ^ i_ram_rdata;
        end
      end
    end

    // Hand the symbol to the RM decoder. One symbol register is enough because the next
    // symbol is read in 12 cycles, well inside the decoder's 56.
    if (feed_take) begin
      if (sym_r == LAST_SYM) begin
        fsm_nxt = FSM_DONE;
      end else begin
        sym_nxt = sym_r + 1'b1;
        issue_step_nxt = '0;
        fsm_nxt = FSM_FEED_READ;
      end
    end

    // Issue the offset reads of the rebuild
    if (rebuild_read && i_ram_gnt) begin
      return_valid_nxt = 1'b1;
      return_step_nxt = STEP_W'(half_r);
      half_nxt = !half_r;
      if (half_r) begin
        sym_nxt = sym_r + 1'b1;
      end
    end

    // Keep the decoded symbol for the high half
    if (rebuild_return && !return_step_r[0]) begin
      cand_nxt = i_cand_symbol;
    end

    // Park a returned row that the lane register cannot take
    if (skid_push) begin
      skid_offset_nxt[skid_wr_r] = i_ram_rdata;
      skid_symbol_nxt[skid_wr_r] = return_symbol;
      skid_wr_nxt = skid_wr_r + 1'b1;
    end
    if (skid_pop) begin
      skid_rd_nxt = skid_rd_r + 1'b1;
    end
    skid_count_nxt = skid_count_r + SKID_COUNT_W'(skid_push) - SKID_COUNT_W'(skid_pop);

    // Send lanes
    if (lane_pop) begin
      lane_valid_nxt = 1'b0;
      lane_last_nxt  = 1'b0;
      if (lane_last_r) begin
        fsm_nxt = FSM_DONE;
      end
    end

    // Add the same fresh word to both shares
    if (lane_load) begin
      lane_a_nxt = share_a ^ i_refresh;
      lane_b_nxt = share_b ^ i_refresh;
      lane_valid_nxt = 1'b1;
      lane_last_nxt = (load_lane_r == LAST_LANE);
      load_lane_nxt = load_lane_r + 1'b1;
    end

    if (fsm_r[S_DONE]) begin
      fsm_nxt = FSM_IDLE;
    end

    // Clear returns to idle and zeroes the datapath
    if (i_clear) begin
      fsm_nxt = FSM_IDLE;
      word_count_nxt = '0;
      sym_nxt = '0;
      issue_step_nxt = '0;
      return_valid_nxt = 1'b0;
      return_step_nxt = '0;
      half_nxt = 1'b0;
      y_nxt = '0;
      cls_nxt = '0;
      cand_nxt = '0;
      skid_offset_nxt = '0;
      skid_symbol_nxt = '0;
      skid_wr_nxt = '0;
      skid_rd_nxt = '0;
      skid_count_nxt = '0;
      lane_a_nxt = '0;
      lane_b_nxt = '0;
      lane_valid_nxt = 1'b0;
      lane_last_nxt = 1'b0;
      load_lane_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_count_r <= '0;
      sym_r <= '0;
      issue_step_r <= '0;
      return_valid_r <= 1'b0;
      return_step_r <= '0;
      half_r <= 1'b0;
      y_r <= '0;
      cls_r <= '0;
      cand_r <= '0;
      skid_offset_r <= '0;
      skid_symbol_r <= '0;
      skid_wr_r <= '0;
      skid_rd_r <= '0;
      skid_count_r <= '0;
      lane_a_r <= '0;
      lane_b_r <= '0;
      lane_valid_r <= 1'b0;
      lane_last_r <= 1'b0;
      load_lane_r <= '0;
    end else begin
      word_count_r <= word_count_nxt;
      sym_r <= sym_nxt;
      issue_step_r <= issue_step_nxt;
      return_valid_r <= return_valid_nxt;
      return_step_r <= return_step_nxt;
      half_r <= half_nxt;
      y_r <= y_nxt;
      cls_r <= cls_nxt;
      cand_r <= cand_nxt;
      skid_offset_r <= skid_offset_nxt;
      skid_symbol_r <= skid_symbol_nxt;
      skid_wr_r <= skid_wr_nxt;
      skid_rd_r <= skid_rd_nxt;
      skid_count_r <= skid_count_nxt;
      lane_a_r <= lane_a_nxt;
      lane_b_r <= lane_b_nxt;
      lane_valid_r <= lane_valid_nxt;
      lane_last_r <= lane_last_nxt;
      load_lane_r <= load_lane_nxt;
    end
  end

  assign o_busy = !fsm_r[S_IDLE];
  assign o_done = fsm_r[S_DONE];
  assign o_ent_req = fsm_r[S_DRAW];
  assign o_feed_valid = fsm_r[S_FEED_OUT];
  assign o_feed_y = y_r;
  assign o_feed_cls = cls_r;
  assign o_feed_index = sym_r;
  assign o_cand_index = sym_r;
  assign o_cand_read = rebuild_return && !return_step_r[0];
  assign o_fsm_err = (fsm_r == '0) || ((fsm_r & (fsm_r - 1'b1)) != '0);

`ifndef SYNTHESIS
  // Antecedents that span an edge also check the reset, because a reset held low for one
  // edge only has risen again before the assertions run at that edge

  // The last-lane flag only comes with a lane
  a_last_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lane_last |-> o_lane_valid);

  // A clear leaves no codeword, masked word, decoded symbol or lane share behind
  a_clear_zeroes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_clear |=> (codeword == '0) && (y_r == '0) && (cand_r == '0) &&
      (skid_offset_r == '0) && (skid_symbol_r == '0) && (lane_a_r == '0) && (lane_b_r == '0));

  // The lane registers load only in a cycle with a fresh refresh word
  a_lane_load_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && !i_clear && !i_refresh_valid |=> $stable(
      lane_a_r
  ) && $stable(
      lane_b_r
  ));

  // Feed and lane handshakes hold while stalled
  a_feed_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_rst_n && o_feed_valid && !i_feed_ready && !i_clear |=> o_feed_valid && $stable(
      o_feed_y
  ) && $stable(
      o_feed_cls
  ));
  a_lane_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_rst_n && o_lane_valid && !i_lane_ready && !i_clear |=> o_lane_valid && $stable(
      o_lane_a
  ) && $stable(
      o_lane_b
  ) && $stable(
      o_lane_last
  ));
  a_feed_index_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_rst_n && o_feed_valid && !i_feed_ready && !i_clear |=> $stable(
      o_feed_index
  ));

  // Candidate reads only in the rebuild
  a_cand_read_rebuild :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cand_read |-> fsm_r[S_REBUILD] && (o_cand_index <= LAST_SYM));

  // Work RAM requests are reads, held until granted
  a_ram_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_rst_n && o_ram_req && !i_ram_gnt && !i_clear |=> o_ram_req && $stable(
      o_ram_addr
  ));
  a_ram_read_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ram_req |-> !o_ram_we);

  // Reads stay in the rows of the running operation
  a_feed_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ram_req && fsm_r[S_FEED_READ] |->
      (o_ram_addr >= WRAM_ADDR_W'(REC_SYM_ROW0)) &&
      (o_ram_addr < WRAM_ADDR_W'(SHARE_B_ROW0 + SHARE_ROWS)));
  a_rebuild_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ram_req && fsm_r[S_REBUILD] |->
      (o_ram_addr >= WRAM_ADDR_W'(REC_SYM_ROW0)) && (o_ram_addr < WRAM_ADDR_W'(REC_ROWS)) &&
      (((o_ram_addr - WRAM_ADDR_W'(REC_SYM_ROW0)) % WRAM_ADDR_W'(REC_ROWS_PER_SYM)) < 9'd2));
  a_ram_in_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ram_req |-> fsm_r[S_FEED_READ] || fsm_r[S_REBUILD]);

  // Entropy only while drawing
  a_ent_in_draw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ent_req |-> fsm_r[S_DRAW]);

  // A returned row always finds room, in the lane register or the skid buffer
  a_skid_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      skid_count_r <= SKID_COUNT_W'(SKID_DEPTH));
  a_skid_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      skid_push |-> (skid_count_r < SKID_COUNT_W'(SKID_DEPTH)) || skid_pop);

  // The last lane is the one loaded after all the others
  a_last_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lane_valid && o_lane_last |-> (load_lane_r == LANE_INDEX_W'(RESPONSE_LANES)));
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_fsm_err);
`endif

endmodule
