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
    output logic        [FEED_INDEX_W-1:0] o_feed_index,
    input  logic                           i_feed_ready,
    input  logic                           i_level_done,
    output logic        [ SYM_INDEX_W-1:0] o_cand_index,
    input  logic        [        GF_M-1:0] i_cand_symbol,
    input  logic                           i_cand_bit,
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
    S_IDLE    = 0,
    S_DRAW    = 1,
    S_ENCODE  = 2,
    S_FEED    = 3,
    S_REBUILD = 4,
    S_DONE    = 5
  } state_index_e;
  localparam int unsigned NUM_STATES = 6;

  localparam logic [NUM_STATES-1:0] FSM_IDLE = NUM_STATES'(1) << S_IDLE;
  localparam logic [NUM_STATES-1:0] FSM_DRAW = NUM_STATES'(1) << S_DRAW;
  localparam logic [NUM_STATES-1:0] FSM_ENCODE = NUM_STATES'(1) << S_ENCODE;
  localparam logic [NUM_STATES-1:0] FSM_FEED = NUM_STATES'(1) << S_FEED;
  localparam logic [NUM_STATES-1:0] FSM_REBUILD = NUM_STATES'(1) << S_REBUILD;
  localparam logic [NUM_STATES-1:0] FSM_DONE = NUM_STATES'(1) << S_DONE;

  // Feed reads of one block, in this order
  localparam int unsigned READ_W = 3;
  localparam logic [READ_W-1:0] READ_SHARE_A = 3'd0;
  localparam logic [READ_W-1:0] READ_OFFSET = 3'd1;
  localparam logic [READ_W-1:0] READ_CLASS_LOW = 3'd2;
  localparam logic [READ_W-1:0] READ_CLASS_HIGH = 3'd3;
  localparam logic [READ_W-1:0] READ_SHARE_B = 3'd4;

  localparam int unsigned WORD_INDEX_W = $clog2(MSG_WORDS);
  localparam logic [WORD_INDEX_W-1:0] LAST_WORD = WORD_INDEX_W'(MSG_WORDS - 1);

  // The level-1 division takes one step per message symbol, the level-2 one per bit
  localparam int unsigned LEVEL2_MESSAGE_BITS = 23;
  localparam logic [SYM_INDEX_W-1:0] LAST_STEP = SYM_INDEX_W'(RS_K - 1);
  localparam logic [SYM_INDEX_W-1:0] LEVEL2_STEPS = SYM_INDEX_W'(LEVEL2_MESSAGE_BITS);

  localparam logic [SYM_INDEX_W-1:0] LAST_BLOCK = SYM_INDEX_W'(RS_N - 1);
  localparam logic [FEED_INDEX_W-1:0] LAST_FEED = FEED_INDEX_W'(GC_LEVELS * RS_N - 1);

  // Returned offset rows waiting for the lane register, enough to cover a read in flight
  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned SKID_PTR_W = $clog2(SKID_DEPTH);
  localparam int unsigned SKID_COUNT_W = $clog2(SKID_DEPTH + 1);

  localparam int unsigned CLASS_HALF = WRAM_DATA_W;

  logic [NUM_STATES-1:0] fsm_r;
  logic [NUM_STATES-1:0] fsm_nxt;

  logic [WORD_INDEX_W-1:0] word_count_r;
  logic [WORD_INDEX_W-1:0] word_count_nxt;
  logic [SYM_INDEX_W-1:0] encode_step_r;
  logic [SYM_INDEX_W-1:0] encode_step_nxt;

  // Read side: block, pass and step of the next read
  logic [SYM_INDEX_W-1:0] block_r;
  logic [SYM_INDEX_W-1:0] block_nxt;
  logic pass_r;
  logic pass_nxt;
  logic [READ_W-1:0] read_step_r;
  logic [READ_W-1:0] read_step_nxt;
  logic reads_done_r;
  logic reads_done_nxt;

  // Row returning from the work RAM
  logic return_valid_r;
  logic return_valid_nxt;
  logic [READ_W-1:0] return_step_r;
  logic [READ_W-1:0] return_step_nxt;
  logic [SYM_INDEX_W-1:0] return_block_r;
  logic [SYM_INDEX_W-1:0] return_block_nxt;
  logic return_pass_r;
  logic return_pass_nxt;

  // Masked word of the block being read, then the feed register
  logic [RM_N-1:0] y_r;
  logic [RM_N-1:0] y_nxt;
  logic [RM_N-1:0] feed_y_r;
  logic [RM_N-1:0] feed_y_nxt;
  logic [CLASS_W*RM_N-1:0] feed_cls_r;
  logic [CLASS_W*RM_N-1:0] feed_cls_nxt;
  logic [FEED_INDEX_W-1:0] feed_index_r;
  logic [FEED_INDEX_W-1:0] feed_index_nxt;
  logic [SYM_INDEX_W-1:0] feed_block_r;
  logic [SYM_INDEX_W-1:0] feed_block_nxt;
  logic feed_pass_r;
  logic feed_pass_nxt;
  logic feed_full_r;
  logic feed_full_nxt;
  logic feed_valid_r;
  logic feed_valid_nxt;
  logic level_seen_r;
  logic level_seen_nxt;

  // Rebuild skid buffer: offset row and decoded block of each returned lane
  logic [SKID_DEPTH-1:0][LANE_W-1:0] skid_offset_r;
  logic [SKID_DEPTH-1:0][LANE_W-1:0] skid_offset_nxt;
  logic [SKID_DEPTH-1:0][GF_M-1:0] skid_symbol_r;
  logic [SKID_DEPTH-1:0][GF_M-1:0] skid_symbol_nxt;
  logic [SKID_DEPTH-1:0] skid_bit_r;
  logic [SKID_DEPTH-1:0] skid_bit_nxt;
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
  logic [SYM_INDEX_W-1:0] load_block_r;
  logic [SYM_INDEX_W-1:0] load_block_nxt;

  logic [RS_N-1:0][GF_M-1:0] level1;
  logic [RS_N-1:0] level2;

  logic start;
  logic encode_init;
  logic word_valid;
  logic encode_step;
  logic feed_read;
  logic feed_return;
  logic feed_take;
  logic rebuild_read;
  logic rebuild_return;
  logic read_granted;
  logic skid_empty;
  logic skid_push;
  logic skid_pop;
  logic lane_load;
  logic lane_pop;

  logic [SYM_INDEX_W-1:0] mask_index;
  logic [GF_M-1:0] mask_symbol;
  logic mask_bit;
  logic [RM_N-1:0] mask_bits;
  logic [GF_M-1:0] cw_symbol;
  logic cw_bit;
  logic [GF_M-1:0] load_symbol;
  logic load_bit;
  logic [LANE_W-1:0] load_offset;
  logic [RM_N-1:0] rebuild_bits;
  logic [LANE_W-1:0] share_a;
  logic [LANE_W-1:0] share_b;
  logic [WRAM_ADDR_W-1:0] offset_row;
  logic [WRAM_ADDR_W-1:0] feed_addr;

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

  // Codeword registers of both levels
  assign encode_init = start && (i_op == ENC_DRAW);
  assign word_valid = fsm_r[S_DRAW] && i_ent_ack;
  assign encode_step = fsm_r[S_ENCODE];

  igp_rs_enc #(
      .WORD_INDEX_W(WORD_INDEX_W)
  ) u_rs_enc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_clear),
      .i_init      (encode_init),
      .i_word_valid(word_valid),
      .i_word_index(word_count_r),
      .i_word      (i_ent_data),
      .i_step      (encode_step),
      .o_codeword  (level1)
  );

  igp_binary_enc #(
      .WORD_INDEX_W(WORD_INDEX_W)
  ) u_binary_enc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_clear),
      .i_init      (encode_init),
      .i_word_valid(word_valid),
      .i_word_index(word_count_r),
      .i_word      (i_ent_data),
      .i_step      (encode_step && (encode_step_r < LEVEL2_STEPS)),
      .o_codeword  (level2)
  );

  // Codeword port for the enrollment engine
  always_comb begin
    cw_symbol = '0;
    cw_bit = 1'b0;
    if (i_cw_index <= LAST_BLOCK) begin
      cw_symbol = level1[i_cw_index];
      cw_bit = level2[i_cw_index];
    end
  end

  igp_rm_enc u_cw_rm (
      .i_symbol(cw_symbol),
      .i_bit   (cw_bit),
      .o_bits  (o_cw_bits)
  );

  // Mask codeword of the returning feed row or of the lane being loaded
  assign mask_index = fsm_r[S_REBUILD] ? load_block_r : return_block_r;

  always_comb begin
    mask_symbol = '0;
    mask_bit = 1'b0;
    if (mask_index <= LAST_BLOCK) begin
      mask_symbol = level1[mask_index];
      mask_bit = level2[mask_index];
    end
  end

  igp_rm_enc u_mask_rm (
      .i_symbol(mask_symbol),
      .i_bit   (mask_bit),
      .o_bits  (mask_bits)
  );

  // Next lane to load, from the skid buffer or straight from the read return
  assign skid_empty = (skid_count_r == '0);
  assign load_symbol = skid_empty ? i_cand_symbol : skid_symbol_r[skid_rd_r];
  assign load_bit = skid_empty ? i_cand_bit : skid_bit_r[skid_rd_r];
  assign load_offset = skid_empty ? i_ram_rdata : skid_offset_r[skid_rd_r];

  igp_rm_enc u_rebuild_rm (
      .i_symbol(load_symbol),
      .i_bit   (load_bit),
      .o_bits  (rebuild_bits)
  );

  // Row addresses of the current block
  assign offset_row = WRAM_ADDR_W'(REC_SYM_ROW0) + (WRAM_ADDR_W'(block_r) << 1) +
      WRAM_ADDR_W'(block_r);

  always_comb begin
    case (read_step_r)
      READ_SHARE_A: feed_addr = WRAM_ADDR_W'(SHARE_A_ROW0) + WRAM_ADDR_W'(block_r);
      READ_SHARE_B: feed_addr = WRAM_ADDR_W'(SHARE_B_ROW0) + WRAM_ADDR_W'(block_r);
      default: feed_addr = offset_row + WRAM_ADDR_W'(read_step_r - READ_OFFSET);
    endcase
  end

  // Work RAM reads, the encoder never writes. The class rows and share B go into the
  // feed register, so they wait until it is empty.
  assign feed_read = fsm_r[S_FEED] && !reads_done_r &&
      ((read_step_r < READ_CLASS_LOW) || !feed_full_r);
  assign rebuild_read = fsm_r[S_REBUILD] && !reads_done_r &&
      ((skid_count_r + SKID_COUNT_W'(return_valid_r)) < SKID_COUNT_W'(SKID_DEPTH));
  assign read_granted = (feed_read || rebuild_read) && i_ram_gnt;

  assign o_ram_req = feed_read || rebuild_read;
  assign o_ram_we = 1'b0;
  assign o_ram_addr = fsm_r[S_REBUILD] ? offset_row : feed_addr;
  assign o_ram_wdata = '0;
  assign o_ram_wmask = '0;

  assign feed_return = fsm_r[S_FEED] && return_valid_r;
  assign feed_take = feed_valid_r && i_feed_ready;

  // Lane shares of the rebuild: A from the decoded block and the offset, B from the mask
  assign share_a = rebuild_bits ^ load_offset;
  assign share_b = mask_bits;

  // Load the lane register when it empties, only with a fresh refresh word
  assign rebuild_return = fsm_r[S_REBUILD] && return_valid_r;
  assign lane_pop = lane_valid_r && i_lane_ready;
  assign lane_load = fsm_r[S_REBUILD] && (!lane_valid_r || lane_pop) &&
      (!skid_empty || rebuild_return) && i_refresh_valid;
  assign skid_pop = lane_load && !skid_empty;
  assign skid_push = rebuild_return && !(lane_load && skid_empty);

  // Next state and datapath
  always_comb begin
    fsm_nxt = fsm_r;
    word_count_nxt = word_count_r;
    encode_step_nxt = encode_step_r;
    block_nxt = block_r;
    pass_nxt = pass_r;
    read_step_nxt = read_step_r;
    reads_done_nxt = reads_done_r;
    return_valid_nxt = 1'b0;
    return_step_nxt = return_step_r;
    return_block_nxt = return_block_r;
    return_pass_nxt = return_pass_r;
    y_nxt = y_r;
    feed_y_nxt = feed_y_r;
    feed_cls_nxt = feed_cls_r;
    feed_index_nxt = feed_index_r;
    feed_block_nxt = feed_block_r;
    feed_pass_nxt = feed_pass_r;
    feed_full_nxt = feed_full_r;
    level_seen_nxt = level_seen_r;
    skid_offset_nxt = skid_offset_r;
    skid_symbol_nxt = skid_symbol_r;
    skid_bit_nxt = skid_bit_r;
    skid_wr_nxt = skid_wr_r;
    skid_rd_nxt = skid_rd_r;
    skid_count_nxt = skid_count_r;
    lane_a_nxt = lane_a_r;
    lane_b_nxt = lane_b_r;
    lane_valid_nxt = lane_valid_r;
    lane_last_nxt = lane_last_r;
    load_block_nxt = load_block_r;

    // Start an operation
    if (start) begin
      word_count_nxt = '0;
      encode_step_nxt = '0;
      block_nxt = '0;
      pass_nxt = 1'b0;
      read_step_nxt = '0;
      reads_done_nxt = 1'b0;
      feed_full_nxt = 1'b0;
      level_seen_nxt = 1'b0;
      load_block_nxt = '0;
      lane_valid_nxt = 1'b0;
      lane_last_nxt = 1'b0;
      case (i_op)
        ENC_DRAW: fsm_nxt = FSM_DRAW;
        ENC_FEED: fsm_nxt = FSM_FEED;
        ENC_REBUILD: fsm_nxt = FSM_REBUILD;
        default: fsm_nxt = FSM_DONE;
      endcase
    end

    // Draw the message words
    if (word_valid) begin
      word_count_nxt = word_count_r + 1'b1;
      if (word_count_r == LAST_WORD) begin
        fsm_nxt = FSM_ENCODE;
      end
    end

    // Count the division steps
    if (encode_step) begin
      encode_step_nxt = encode_step_r + 1'b1;
      if (encode_step_r == LAST_STEP) begin
        fsm_nxt = FSM_DONE;
      end
    end

    // Step through the reads: five rows per block in the feed, the offset row in the rebuild
    if (read_granted) begin
      return_valid_nxt = 1'b1;
      return_step_nxt  = read_step_r;
      return_block_nxt = block_r;
      return_pass_nxt  = pass_r;
      if (fsm_r[S_FEED] && (read_step_r != READ_SHARE_B)) begin
        read_step_nxt = read_step_r + 1'b1;
      end else begin
        read_step_nxt = '0;
        block_nxt = block_r + 1'b1;
        if (block_r == LAST_BLOCK) begin
          block_nxt = '0;
          pass_nxt = 1'b1;
          reads_done_nxt = pass_r || fsm_r[S_REBUILD];
        end
      end
    end

    // Combine the returned rows: A, then h, then the mask codeword, then B
    if (feed_return) begin
      case (return_step_r)
        READ_SHARE_A: y_nxt = i_ram_rdata;
        READ_OFFSET: y_nxt = y_r ^ i_ram_rdata;
        READ_CLASS_LOW: begin
          y_nxt = y_r ^ mask_bits;
          feed_cls_nxt[CLASS_HALF-1:0] = i_ram_rdata;
        end
        READ_CLASS_HIGH: feed_cls_nxt[2*CLASS_HALF-1:CLASS_HALF] = i_ram_rdata;
        default: begin
          feed_y_nxt = y_r ^ i_ram_rdata;
          feed_index_nxt = return_pass_r ? FEED_INDEX_W'(RS_N) + FEED_INDEX_W'(return_block_r) :
              FEED_INDEX_W'(return_block_r);
          feed_block_nxt = return_block_r;
          feed_pass_nxt = return_pass_r;
          feed_full_nxt = 1'b1;
        end
      endcase
    end

    // Hand the block to the decoder pair
    if (feed_take) begin
      feed_full_nxt = 1'b0;
      if (feed_index_r == LAST_FEED) begin
        fsm_nxt = FSM_DONE;
      end
    end

    // Hold level-2 blocks back until the pair has finished level 1
    if (fsm_r[S_FEED] && i_level_done) begin
      level_seen_nxt = 1'b1;
    end

    // Park a returned row that the lane register cannot take
    if (skid_push) begin
      skid_offset_nxt[skid_wr_r] = i_ram_rdata;
      skid_symbol_nxt[skid_wr_r] = i_cand_symbol;
      skid_bit_nxt[skid_wr_r] = i_cand_bit;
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
      lane_last_nxt = (load_block_r == LAST_BLOCK);
      load_block_nxt = load_block_r + 1'b1;
    end

    if (fsm_r[S_DONE]) begin
      fsm_nxt = FSM_IDLE;
    end

    // Clear returns to idle and zeroes the datapath
    if (i_clear) begin
      fsm_nxt = FSM_IDLE;
      word_count_nxt = '0;
      encode_step_nxt = '0;
      block_nxt = '0;
      pass_nxt = 1'b0;
      read_step_nxt = '0;
      reads_done_nxt = 1'b0;
      return_valid_nxt = 1'b0;
      return_step_nxt = '0;
      return_block_nxt = '0;
      return_pass_nxt = 1'b0;
      y_nxt = '0;
      feed_y_nxt = '0;
      feed_cls_nxt = '0;
      feed_index_nxt = '0;
      feed_block_nxt = '0;
      feed_pass_nxt = 1'b0;
      feed_full_nxt = 1'b0;
      level_seen_nxt = 1'b0;
      skid_offset_nxt = '0;
      skid_symbol_nxt = '0;
      skid_bit_nxt = '0;
      skid_wr_nxt = '0;
      skid_rd_nxt = '0;
      skid_count_nxt = '0;
      lane_a_nxt = '0;
      lane_b_nxt = '0;
      lane_valid_nxt = 1'b0;
      lane_last_nxt = 1'b0;
      load_block_nxt = '0;
    end
  end

  // A level-2 block is valid only once the level-1 done has been seen
  assign feed_valid_nxt = feed_full_nxt && (!feed_pass_nxt || level_seen_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_count_r <= '0;
      encode_step_r <= '0;
      block_r <= '0;
      pass_r <= 1'b0;
      read_step_r <= '0;
      reads_done_r <= 1'b0;
      return_valid_r <= 1'b0;
      return_step_r <= '0;
      return_block_r <= '0;
      return_pass_r <= 1'b0;
      y_r <= '0;
      feed_y_r <= '0;
      feed_cls_r <= '0;
      feed_index_r <= '0;
      feed_block_r <= '0;
      feed_pass_r <= 1'b0;
      feed_full_r <= 1'b0;
      feed_valid_r <= 1'b0;
      level_seen_r <= 1'b0;
      skid_offset_r <= '0;
      skid_symbol_r <= '0;
      skid_bit_r <= '0;
      skid_wr_r <= '0;
      skid_rd_r <= '0;
      skid_count_r <= '0;
      lane_a_r <= '0;
      lane_b_r <= '0;
      lane_valid_r <= 1'b0;
      lane_last_r <= 1'b0;
      load_block_r <= '0;
    end else begin
      word_count_r <= word_count_nxt;
      encode_step_r <= encode_step_nxt;
      block_r <= block_nxt;
      pass_r <= pass_nxt;
      read_step_r <= read_step_nxt;
      reads_done_r <= reads_done_nxt;
      return_valid_r <= return_valid_nxt;
      return_step_r <= return_step_nxt;
      return_block_r <= return_block_nxt;
      return_pass_r <= return_pass_nxt;
      y_r <= y_nxt;
      feed_y_r <= feed_y_nxt;
      feed_cls_r <= feed_cls_nxt;
      feed_index_r <= feed_index_nxt;
      feed_block_r <= feed_block_nxt;
      feed_pass_r <= feed_pass_nxt;
      feed_full_r <= feed_full_nxt;
      feed_valid_r <= feed_valid_nxt;
      level_seen_r <= level_seen_nxt;
      skid_offset_r <= skid_offset_nxt;
      skid_symbol_r <= skid_symbol_nxt;
      skid_bit_r <= skid_bit_nxt;
      skid_wr_r <= skid_wr_nxt;
      skid_rd_r <= skid_rd_nxt;
      skid_count_r <= skid_count_nxt;
      lane_a_r <= lane_a_nxt;
      lane_b_r <= lane_b_nxt;
      lane_valid_r <= lane_valid_nxt;
      lane_last_r <= lane_last_nxt;
      load_block_r <= load_block_nxt;
    end
  end

  assign o_busy = !fsm_r[S_IDLE];
  assign o_done = fsm_r[S_DONE];
  assign o_ent_req = fsm_r[S_DRAW];
  assign o_feed_valid = feed_valid_r;
  assign o_feed_y = feed_y_r;
  assign o_feed_cls = feed_cls_r;
  assign o_feed_index = feed_index_r;
  assign o_cand_index = fsm_r[S_REBUILD] ? return_block_r : feed_block_r;
  assign o_cand_read = rebuild_return;
  assign o_lane_valid = lane_valid_r;
  assign o_lane_a = lane_a_r;
  assign o_lane_b = lane_b_r;
  assign o_lane_last = lane_last_r;
  assign o_fsm_err = (fsm_r == '0) || ((fsm_r & (fsm_r - 1'b1)) != '0);

`ifndef SYNTHESIS
  // Antecedents that span an edge also check the reset, because a reset held low for one
  // edge only has risen again before the assertions run at that edge

  // The last-lane flag only comes with a lane
  a_last_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lane_last |-> o_lane_valid);

  // A clear leaves no codeword, masked word, decoded block or lane share behind
  a_clear_zeroes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_clear |=> (level1 == '0) && (level2 == '0) && (y_r == '0) &&
      (feed_y_r == '0) && (skid_offset_r == '0) && (skid_symbol_r == '0) &&
      (skid_bit_r == '0) && (lane_a_r == '0) && (lane_b_r == '0));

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
  ) && $stable(
      o_feed_index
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

  // Rows for the feed register only arrive while it is empty
  a_feed_write_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      feed_return && (return_step_r >= READ_CLASS_LOW) |-> !feed_full_r);

  // Feed indices run from 0 to 93, level 2 only after the level-1 done
  a_feed_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_feed_valid |-> (o_feed_index <= LAST_FEED) &&
      (feed_pass_r == (o_feed_index >= FEED_INDEX_W'(RS_N))));
  a_level2_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_feed_valid && feed_pass_r |-> level_seen_r);

  // Candidate reads only in the rebuild
  a_cand_read_rebuild :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cand_read |-> fsm_r[S_REBUILD] && (o_cand_index <= LAST_BLOCK));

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
      o_ram_req && fsm_r[S_FEED] |->
      (o_ram_addr >= WRAM_ADDR_W'(REC_SYM_ROW0)) &&
      (o_ram_addr < WRAM_ADDR_W'(SHARE_B_ROW0 + SHARE_ROWS)) &&
      ((o_ram_addr < WRAM_ADDR_W'(REC_PAD_ROW0)) ||
      (o_ram_addr >= WRAM_ADDR_W'(SHARE_A_ROW0))));
  a_rebuild_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ram_req && fsm_r[S_REBUILD] |->
      (o_ram_addr >= WRAM_ADDR_W'(REC_SYM_ROW0)) && (o_ram_addr < WRAM_ADDR_W'(REC_PAD_ROW0)) &&
      (((o_ram_addr - WRAM_ADDR_W'(REC_SYM_ROW0)) % WRAM_ADDR_W'(REC_ROWS_PER_SYM)) == '0));
  a_ram_in_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ram_req |-> fsm_r[S_FEED] || fsm_r[S_REBUILD]);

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
      o_lane_valid && o_lane_last |-> (load_block_r == SYM_INDEX_W'(RS_N)));
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_fsm_err);
`endif

endmodule
