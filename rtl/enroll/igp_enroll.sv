// Enrollment engine

module igp_enroll
  import igp_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_clear,
    input  logic                    i_start,
    input  logic                    i_majority,
    input  logic                    i_first,
    input  logic                    i_ro,
    output logic                    o_busy,
    output logic                    o_done,
    input  logic                    i_word_valid,
    input  logic [  PUF_ADDR_W-1:0] i_word_index,
    input  logic [  PUF_WORD_W-1:0] i_word_a,
    input  logic [  PUF_WORD_W-1:0] i_word_b,
    input  logic [2*PUF_WORD_W-1:0] i_word_cls,
    output logic                    o_word_ready,
    output logic                    o_ram_req,
    output logic                    o_ram_we,
    output logic [ WRAM_ADDR_W-1:0] o_ram_addr,
    output logic [ WRAM_DATA_W-1:0] o_ram_wdata,
    output logic [ WRAM_DATA_W-1:0] o_ram_wmask,
    input  logic                    i_ram_gnt,
    input  logic [ WRAM_DATA_W-1:0] i_ram_rdata,
    output logic                    o_ent_req,
    input  logic                    i_ent_ack,
    input  logic [            31:0] i_ent_data,
    output logic [ SYM_INDEX_W-1:0] o_cw_index,
    input  logic [        RM_N-1:0] i_cw_bits,
    output logic                    o_lane_valid,
    output logic [      LANE_W-1:0] o_lane_a,
    output logic [      LANE_W-1:0] o_lane_b,
    output logic                    o_lane_last,
    input  logic                    i_lane_ready,
    input  logic [   REFRESH_W-1:0] i_refresh,
    input  logic                    i_refresh_valid,
    output logic                    o_fsm_err
);

  typedef enum int unsigned {
    N_IDLE     = 0,
    N_ACCUM    = 1,
    N_MAJORITY = 2,
    N_DONE     = 3
  } enroll_state_e;
  localparam int unsigned NUM_N = 4;
  localparam logic [NUM_N-1:0] FSM_IDLE = NUM_N'(1) << N_IDLE;

  // A row carries two PUF words, one block of the code
  localparam int unsigned ROW_W = WRAM_DATA_W;
  localparam int unsigned PLANES = COUNT_W;
  localparam int unsigned PLANE_INDEX_W = 3;
  localparam int unsigned BLOCKS = PUF_WORDS / 2;
  localparam int unsigned BLOCK_W = $clog2(BLOCKS + 1);
  localparam int unsigned STEP_W = 4;
  localparam logic [BLOCK_W-1:0] LAST_BLOCK = BLOCK_W'(BLOCKS - 1);
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(2 * PLANES - 1);
  localparam logic [STEP_W-1:0] LAST_FIRST_STEP = STEP_W'(PLANES - 1);
  localparam logic [STEP_W-1:0] LAST_RO_STEP = STEP_W'(1);
  localparam logic [WRAM_ADDR_W-1:0] COUNT_BASE = WRAM_ADDR_W'(COUNT_ROW0);
  localparam logic [WRAM_ADDR_W-1:0] RECORD_BASE = WRAM_ADDR_W'(REC_SYM_ROW0);
  localparam logic [WRAM_ADDR_W-1:0] RECORD_END = WRAM_ADDR_W'(REC_ROWS);
  localparam logic [WRAM_ADDR_W-1:0] PLANE_STRIDE = WRAM_ADDR_W'(PLANES);
  localparam logic [WRAM_ADDR_W-1:0] RECORD_STRIDE = WRAM_ADDR_W'(REC_ROWS_PER_SYM);
  localparam logic [WRAM_ADDR_W-1:0] CLASS_ROW = WRAM_ADDR_W'(1);
  localparam logic [ROW_W-1:0] LOW_HALF = ROW_W'({PUF_WORD_W{1'b1}});

  logic [NUM_N-1:0] fsm_r;
  logic [NUM_N-1:0] fsm_nxt;

  logic start;
  logic wipe;
  logic accum;
  logic majority;
  logic first_r;
  logic first_nxt;
  logic ro_r;
  logic ro_nxt;

  // Read returns and the row buffer (plane rows, or two read slots when counting)
  logic ret_r;
  logic ret_nxt;
  logic [PLANE_INDEX_W-1:0] ret_index_r;
  logic [PLANE_INDEX_W-1:0] ret_index_nxt;
  logic [PLANES-1:0][ROW_W-1:0] buffer_r;
  logic [PLANES-1:0][ROW_W-1:0] buffer_nxt;

  // Accumulate pass
  logic [ROW_W-1:0] stage_a_r;
  logic [ROW_W-1:0] stage_a_nxt;
  logic [ROW_W-1:0] stage_b_r;
  logic [ROW_W-1:0] stage_b_nxt;
  logic stage_high_r;
  logic stage_high_nxt;
  logic stage_full_r;
  logic stage_full_nxt;
  logic pair_busy_r;
  logic pair_busy_nxt;
  logic [STEP_W-1:0] step_r;
  logic [STEP_W-1:0] step_nxt;
  logic [ROW_W-1:0] carry_r;
  logic [ROW_W-1:0] carry_nxt;
  logic [WRAM_ADDR_W-1:0] pair_row_r;
  logic [WRAM_ADDR_W-1:0] pair_row_nxt;
  logic [BLOCK_W-1:0] pairs_r;
  logic [BLOCK_W-1:0] pairs_nxt;
  logic high_word_r;
  logic high_word_nxt;

  logic accept;
  logic load_pair;
  logic step_we;
  logic [PLANE_INDEX_W-1:0] step_plane;
  logic step_last;
  logic acc_gnt;
  logic acc_finish;
  logic [ROW_W-1:0] old_plane;
  logic [WRAM_ADDR_W-1:0] ro_addr;
  logic [ROW_W-1:0] ro_data;
  logic [ROW_W-1:0] ro_mask;

  // Majority pass data
  logic [ROW_W-1:0] tie_r;
  logic [ROW_W-1:0] tie_nxt;
  logic [ROW_W-1:0] response_r;
  logic [ROW_W-1:0] response_nxt;
  logic [ROW_W-1:0] offset_r;
  logic [ROW_W-1:0] offset_nxt;
  logic [2*ROW_W-1:0] class_r;
  logic [2*ROW_W-1:0] class_nxt;

  logic maj_read;
  logic [WRAM_ADDR_W-1:0] maj_read_addr;
  logic [PLANE_INDEX_W-1:0] maj_read_plane;
  logic maj_write;
  logic [WRAM_ADDR_W-1:0] maj_write_addr;
  logic [2:0] maj_write_step;
  logic maj_write_pad;
  logic tie_high;
  logic compute;
  logic res_complete;
  logic maj_finish;
  logic ent_move;
  logic [ROW_W-1:0] bit_value;
  logic [2*ROW_W-1:0] bit_class;
  logic [ROW_W-1:0] record_data;

  // Lane registers, the response split into two shares with a fresh word
  logic [LANE_W-1:0] lane_a_r;
  logic [LANE_W-1:0] lane_a_nxt;
  logic [LANE_W-1:0] lane_b_r;
  logic [LANE_W-1:0] lane_b_nxt;
  logic lane_valid_r;
  logic lane_valid_nxt;
  logic response_lane_valid;
  logic response_lane_last;
  logic lane_load;
  logic lane_pop;

  // Control state flops
  igp_flop #(
      .WIDTH      (NUM_N),
      .RESET_VALUE(FSM_IDLE)
  ) u_fsm (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (fsm_nxt),
      .o_q    (fsm_r)
  );

  assign start = fsm_r[N_IDLE] && i_start;
  assign wipe = i_clear || start || fsm_r[N_DONE];
  assign accum = fsm_r[N_ACCUM];
  assign majority = fsm_r[N_MAJORITY];

  // Select the pass, and return to idle after done
  always_comb begin
    fsm_nxt = '0;
    if (fsm_r[N_IDLE]) begin
      if (!i_start) begin
        fsm_nxt[N_IDLE] = 1'b1;
      end else if (i_majority) begin
        fsm_nxt[N_MAJORITY] = 1'b1;
      end else begin
        fsm_nxt[N_ACCUM] = 1'b1;
      end
    end
    if (fsm_r[N_ACCUM]) begin
      if (acc_finish) begin
        fsm_nxt[N_DONE] = 1'b1;
      end else begin
        fsm_nxt[N_ACCUM] = 1'b1;
      end
    end
    if (fsm_r[N_MAJORITY]) begin
      if (maj_finish) begin
        fsm_nxt[N_DONE] = 1'b1;
      end else begin
        fsm_nxt[N_MAJORITY] = 1'b1;
      end
    end
    if (fsm_r[N_DONE]) begin
      fsm_nxt[N_IDLE] = 1'b1;
    end
    if (i_clear) begin
      fsm_nxt = FSM_IDLE;
    end
  end

  assign first_nxt = i_clear ? 1'b0 : (start ? i_first : first_r);
  assign ro_nxt = i_clear ? 1'b0 : (start ? i_ro : ro_r);

  // Accumulate pass. SRAM mode ripples one readout into the five count planes, RO mode
  // writes each word and its classes straight into the record.

  // Collect a word pair as shares, or take one RO word when the last one is written
  assign o_word_ready = accum && (ro_r ? !pair_busy_r : !stage_full_r);
  assign accept = i_word_valid && o_word_ready;

  // Order the accesses of a pair so each write follows its read by two steps:
  // read 0, read 1, write 0, read 2, write 1, read 3, write 2, read 4, write 3,
  // write 4. The first readout and RO mode only write.
  always_comb begin
    step_we = 1'b1;
    step_plane = step_r[PLANE_INDEX_W-1:0];
    if (!first_r && !ro_r) begin
      case (step_r)
        4'd0: {step_we, step_plane} = {1'b0, 3'd0};
        4'd1: {step_we, step_plane} = {1'b0, 3'd1};
        4'd2: {step_we, step_plane} = {1'b1, 3'd0};
        4'd3: {step_we, step_plane} = {1'b0, 3'd2};
        4'd4: {step_we, step_plane} = {1'b1, 3'd1};
        4'd5: {step_we, step_plane} = {1'b0, 3'd3};
        4'd6: {step_we, step_plane} = {1'b1, 3'd2};
        4'd7: {step_we, step_plane} = {1'b0, 3'd4};
        4'd8: {step_we, step_plane} = {1'b1, 3'd3};
        default: {step_we, step_plane} = {1'b1, 3'd4};
      endcase
    end
  end

  always_comb begin
    if (ro_r) begin
      step_last = (step_r == LAST_RO_STEP);
    end else begin
      step_last = first_r ? (step_r == LAST_FIRST_STEP) : (step_r == LAST_STEP);
    end
  end

  assign acc_gnt = accum && pair_busy_r && i_ram_gnt;
  assign acc_finish = acc_gnt && step_last && (pairs_r == LAST_BLOCK) && (!ro_r || high_word_r);
  assign old_plane = first_r ? '0 : buffer_r[step_plane[0]];
  assign load_pair = accum && stage_full_r && (!pair_busy_r || (acc_gnt && step_last));

  always_comb begin
    stage_a_nxt = stage_a_r;
    stage_b_nxt = stage_b_r;
    stage_high_nxt = stage_high_r;
    stage_full_nxt = stage_full_r;
    pair_busy_nxt = pair_busy_r;
    step_nxt = step_r;
    carry_nxt = carry_r;
    pair_row_nxt = pair_row_r;
    pairs_nxt = pairs_r;
    high_word_nxt = high_word_r;
    if (wipe) begin
      stage_a_nxt = '0;
      stage_b_nxt = '0;
      stage_high_nxt = 1'b0;
      stage_full_nxt = 1'b0;
      pair_busy_nxt = 1'b0;
      step_nxt = '0;
      carry_nxt = '0;
      pair_row_nxt = (start && i_ro) ? RECORD_BASE : COUNT_BASE;
      pairs_nxt = '0;
      high_word_nxt = 1'b0;
    end else if (ro_r) begin
      // Take an RO word into its half of the row, the shares combined
      if (accept) begin
        carry_nxt = '0;
        if (high_word_r) begin
          carry_nxt[ROW_W-1:PUF_WORD_W] = i_word_a ^ i_word_b;
        end else begin
          carry_nxt[PUF_WORD_W-1:0] = i_word_a ^ i_word_b;
        end
        pair_busy_nxt = 1'b1;
        step_nxt = '0;
      end

      // Write the offset half and then the class row, dropping the word once written
      if (acc_gnt) begin
        step_nxt  = step_r + 1'b1;
        carry_nxt = '0;
        if (step_last) begin
          pair_busy_nxt = 1'b0;
          high_word_nxt = !high_word_r;
          if (high_word_r) begin
            pairs_nxt = pairs_r + 1'b1;
            pair_row_nxt = pair_row_r + RECORD_STRIDE;
          end
        end
      end
    end else begin
      // Take a word into its half of the pair
      if (accept && !stage_high_r) begin
        stage_a_nxt[PUF_WORD_W-1:0] = i_word_a;
        stage_b_nxt[PUF_WORD_W-1:0] = i_word_b;
        stage_high_nxt = 1'b1;
      end else if (accept) begin
        stage_a_nxt[ROW_W-1:PUF_WORD_W] = i_word_a;
        stage_b_nxt[ROW_W-1:PUF_WORD_W] = i_word_b;
        stage_high_nxt = 1'b0;
        stage_full_nxt = 1'b1;
      end

      // Step through the planes, each write passing the carry up
      if (acc_gnt) begin
        step_nxt = step_r + 1'b1;
        if (step_we) begin
          carry_nxt = old_plane & carry_r;
        end
        if (step_last) begin
          pair_busy_nxt = 1'b0;
          pair_row_nxt = pair_row_r + PLANE_STRIDE;
          pairs_nxt = pairs_r + 1'b1;
        end
      end

      // Start the next pair, combining the shares at the carry input
      if (load_pair) begin
        carry_nxt = stage_a_r ^ stage_b_r;
        stage_a_nxt = '0;
        stage_b_nxt = '0;
        stage_full_nxt = 1'b0;
        pair_busy_nxt = 1'b1;
        step_nxt = '0;
      end
    end
  end

  // Offset half of an RO word under the bit mask, then its class row in full
  always_comb begin
    ro_addr = pair_row_r;
    ro_data = carry_r;
    ro_mask = high_word_r ? ~LOW_HALF : LOW_HALF;
    if (step_r[0]) begin
      ro_addr = pair_row_r + CLASS_ROW + WRAM_ADDR_W'(high_word_r);
      ro_data = class_r[ROW_W-1:0];
      ro_mask = '1;
    end
  end

  // Majority pass, one block (two PUF words, one lane) at a time
  igp_enroll_majority #(
      .PLANE_INDEX_W(PLANE_INDEX_W)
  ) u_majority (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wipe      (wipe),
      .i_start_ro  (start && i_ro),
      .i_active    (majority),
      .i_ro        (ro_r),
      .i_ram_gnt   (i_ram_gnt),
      .i_ret       (ret_r),
      .o_read      (maj_read),
      .o_read_addr (maj_read_addr),
      .o_read_plane(maj_read_plane),
      .o_write     (maj_write),
      .o_write_addr(maj_write_addr),
      .o_write_step(maj_write_step),
      .o_write_pad (maj_write_pad),
      .o_compute   (compute),
      .o_cw_index  (o_cw_index),
      .o_ent_req   (o_ent_req),
      .i_ent_ack   (i_ent_ack),
      .o_tie_high  (tie_high),
      .o_release   (res_complete),
      .o_lane_valid(response_lane_valid),
      .o_lane_last (response_lane_last),
      .i_lane_ready(lane_pop),
      .o_finish    (maj_finish)
  );

  assign ent_move = o_ent_req && i_ent_ack;

  // Majority bit and class of every bit from its count. In RO mode the bit is the
  // offset row as read, and the classes are already in the record.
  always_comb begin
    for (int unsigned i = 0; i < ROW_W; i++) begin
      logic [PLANES-1:0] count;
      count = {buffer_r[4][i], buffer_r[3][i], buffer_r[2][i], buffer_r[1][i], buffer_r[0][i]};
      bit_value[i] = (count > 5'd8) || ((count == 5'd8) && tie_r[i]);
      if (ro_r) begin
        bit_value[i] = buffer_r[0][i];
      end
      case (count)
        5'd7, 5'd8, 5'd9: bit_class[2*i+:2] = 2'd0;
        5'd5, 5'd6, 5'd10, 5'd11: bit_class[2*i+:2] = 2'd1;
        5'd2, 5'd3, 5'd4, 5'd12, 5'd13, 5'd14: bit_class[2*i+:2] = 2'd2;
        default: bit_class[2*i+:2] = 2'd3;
      endcase
    end
  end

  // Data of each record write: offset row, two class rows, and zero for a pad row
  always_comb begin
    case (maj_write_step)
      3'd0: record_data = offset_r;
      3'd1: record_data = class_r[ROW_W-1:0];
      default: record_data = class_r[2*ROW_W-1:ROW_W];
    endcase
    if (maj_write_pad) begin
      record_data = '0;
    end
  end

  // Hold the tie words and the record stage, or the classes of an RO word
  always_comb begin
    tie_nxt = tie_r;
    response_nxt = response_r;
    offset_nxt = offset_r;
    class_nxt = class_r;
    if (wipe) begin
      tie_nxt = '0;
      response_nxt = '0;
      offset_nxt = '0;
      class_nxt = '0;
    end else if (accum && ro_r) begin
      if (accept) begin
        class_nxt = {{ROW_W{1'b0}}, i_word_cls};
      end
    end else if (majority) begin
      // Tie words, PUF word order
      if (ent_move) begin
        if (tie_high) begin
          tie_nxt[ROW_W-1:PUF_WORD_W] = i_ent_data;
        end else begin
          tie_nxt[PUF_WORD_W-1:0] = i_ent_data;
        end
      end

      // Drop the block once written and sent
      if (res_complete) begin
        response_nxt = '0;
        offset_nxt = '0;
        class_nxt = '0;
      end

      // Load a fetched block
      if (compute) begin
        response_nxt = bit_value;
        offset_nxt = bit_value ^ i_cw_bits;
        class_nxt = ro_r ? '0 : bit_class;
        tie_nxt = '0;
      end
    end
  end

  // Split the block's response into its lane shares, only with a fresh refresh word
  assign lane_load = response_lane_valid && !lane_valid_r && i_refresh_valid;
  assign lane_pop  = lane_valid_r && i_lane_ready;

  always_comb begin
    lane_a_nxt = lane_a_r;
    lane_b_nxt = lane_b_r;
    lane_valid_nxt = lane_valid_r;
    if (wipe) begin
      lane_a_nxt = '0;
      lane_b_nxt = '0;
      lane_valid_nxt = 1'b0;
    end else if (lane_load) begin
      lane_a_nxt = response_r ^ i_refresh;
      lane_b_nxt = i_refresh;
      lane_valid_nxt = 1'b1;
    end else if (lane_pop) begin
      lane_valid_nxt = 1'b0;
    end
  end

  // Track read returns for both passes
  always_comb begin
    ret_nxt = 1'b0;
    ret_index_nxt = ret_index_r;
    if (!wipe && acc_gnt && !step_we) begin
      ret_nxt = 1'b1;
      ret_index_nxt = {2'b00, step_plane[0]};
    end
    if (!wipe && majority && maj_read && i_ram_gnt) begin
      ret_nxt = 1'b1;
      ret_index_nxt = maj_read_plane;
    end
  end

  // Fill the row buffer
  always_comb begin
    buffer_nxt = buffer_r;
    if (wipe) begin
      buffer_nxt = '0;
    end else if (ret_r) begin
      buffer_nxt[ret_index_r] = i_ram_rdata;
    end
  end

  // Drive the work RAM port
  always_comb begin
    o_ram_req = 1'b0;
    o_ram_we = 1'b0;
    o_ram_addr = '0;
    o_ram_wdata = '0;
    o_ram_wmask = '1;
    if (accum && pair_busy_r && ro_r) begin
      o_ram_req = 1'b1;
      o_ram_we = 1'b1;
      o_ram_addr = ro_addr;
      o_ram_wdata = ro_data;
      o_ram_wmask = ro_mask;
    end else if (accum && pair_busy_r) begin
      o_ram_req = 1'b1;
      o_ram_we = step_we;
      o_ram_addr = pair_row_r + WRAM_ADDR_W'(step_plane);
      o_ram_wdata = step_we ? (old_plane ^ carry_r) : '0;
    end else if (majority && maj_read) begin
      o_ram_req  = 1'b1;
      o_ram_addr = maj_read_addr;
    end else if (majority && maj_write) begin
      o_ram_req = 1'b1;
      o_ram_we = 1'b1;
      o_ram_addr = maj_write_addr;
      o_ram_wdata = record_data;
    end
  end

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= 1'b0;
      ro_r <= 1'b0;
      ret_r <= 1'b0;
      ret_index_r <= '0;
      buffer_r <= '0;
      stage_a_r <= '0;
      stage_b_r <= '0;
      stage_high_r <= 1'b0;
      stage_full_r <= 1'b0;
      pair_busy_r <= 1'b0;
      step_r <= '0;
      carry_r <= '0;
      pair_row_r <= COUNT_BASE;
      pairs_r <= '0;
      high_word_r <= 1'b0;
      tie_r <= '0;
      response_r <= '0;
      offset_r <= '0;
      class_r <= '0;
      lane_a_r <= '0;
      lane_b_r <= '0;
      lane_valid_r <= 1'b0;
    end else begin
      first_r <= first_nxt;
      ro_r <= ro_nxt;
      ret_r <= ret_nxt;
      ret_index_r <= ret_index_nxt;
      buffer_r <= buffer_nxt;
      stage_a_r <= stage_a_nxt;
      stage_b_r <= stage_b_nxt;
      stage_high_r <= stage_high_nxt;
      stage_full_r <= stage_full_nxt;
      pair_busy_r <= pair_busy_nxt;
      step_r <= step_nxt;
      carry_r <= carry_nxt;
      pair_row_r <= pair_row_nxt;
      pairs_r <= pairs_nxt;
      high_word_r <= high_word_nxt;
      tie_r <= tie_nxt;
      response_r <= response_nxt;
      offset_r <= offset_nxt;
      class_r <= class_nxt;
      lane_a_r <= lane_a_nxt;
      lane_b_r <= lane_b_nxt;
      lane_valid_r <= lane_valid_nxt;
    end
  end

  // Outputs
  assign o_lane_valid = lane_valid_r;
  assign o_lane_a = lane_a_r;
  assign o_lane_b = lane_b_r;
  assign o_lane_last = lane_valid_r && response_lane_last;
  assign o_busy = !fsm_r[N_IDLE];
  assign o_done = fsm_r[N_DONE];
  assign o_fsm_err = !$onehot(fsm_r);

`ifndef SYNTHESIS
  logic [PUF_ADDR_W-1:0] words_seen_r;
  logic secrets_zero;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || wipe) begin
      words_seen_r <= '0;
    end else if (accept) begin
      words_seen_r <= words_seen_r + 1'b1;
    end
  end

  // Every block is one work RAM row and one lane
  initial begin
    a_block_row : assert ((RM_N == ROW_W) && (LANE_W == ROW_W) && (2 * BLOCKS == PUF_WORDS));
  end

  assign secrets_zero = (stage_a_r == '0) && (stage_b_r == '0) && (carry_r == '0) &&
      (buffer_r == '0) && (response_r == '0) && (offset_r == '0) && (tie_r == '0) &&
      (lane_a_r == '0) && (lane_b_r == '0);

  // A clear or the end of a pass leaves no share, count, response, offset or tie word
  a_clear_zeroes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_clear |=> secrets_zero);
  a_done_zeroes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_done |=> secrets_zero);

  // The lane registers load only in a cycle with a fresh refresh word
  a_lane_load_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && !wipe && !i_refresh_valid |=> $stable(
      lane_a_r
  ) && $stable(
      lane_b_r
  ));

  // A lane share register holds a block's response only while that block waits to be sent
  a_lane_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_valid_r |-> majority && response_lane_valid);

  // Words arrive in index order
  a_word_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) accept |-> (i_word_index == words_seen_r));

  // Count planes stay inside their rows
  a_count_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (accum && !ro_r && o_ram_req) |->
      (o_ram_addr >= COUNT_BASE));

  // RO mode reaches only the block and pad rows of the record, and accumulates without reading
  a_ro_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ro_r && o_ram_req) |->
      (o_ram_addr >= RECORD_BASE) && (o_ram_addr < RECORD_END));
  a_ro_accum_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (accum && ro_r && o_ram_req) |->
      o_ram_we && (step_r[0] ? (o_ram_wmask == '1) :
      ((o_ram_wmask == LOW_HALF) || (o_ram_wmask == ~LOW_HALF))));

  // The dispatcher runs one RO accumulate pass, as the first
  a_ro_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (start && i_ro && !i_majority) |->
      i_first);

  // A read is back before the buffer entry is used
  a_write_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (accum && o_ram_req && o_ram_we && !first_r && !ro_r) |->
      !(ret_r && (ret_index_r == {2'b00, step_plane[0]})));

  // The RAM request holds until granted
  a_ram_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_rst_n && !i_clear && (o_ram_req && !i_ram_gnt) |=> o_ram_req &&
      $stable(
      o_ram_we
  ) && $stable(
      o_ram_addr
  ) && $stable(
      o_ram_wdata
  ) && $stable(
      o_ram_wmask
  ));

  // The lane holds while stalled
  a_lane_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_rst_n && !i_clear && (o_lane_valid && !i_lane_ready) |=> o_lane_valid && $stable(
      o_lane_a
  ) && $stable(
      o_lane_b
  ) && $stable(
      o_lane_last
  ));

  // Counts never pass the number of readouts
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (compute && !ro_r) |->
      ((buffer_r[4] & (buffer_r[3] | buffer_r[2] | buffer_r[1] | buffer_r[0])) == '0));

  // Starts arrive only while idle
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_start && !i_clear) |-> fsm_r[N_IDLE]);

  // Done is a single pulse
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_done |=> !o_done);
`endif

endmodule
