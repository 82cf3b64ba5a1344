// Ring-oscillator front end

module igp_puf_ro
  import igp_pkg::*;
#(
    parameter int unsigned GROUPS = RO_GROUPS,
    parameter int unsigned PAIRS  = RO_PAIRS
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  config_t                    i_cfg,
    input  logic                       i_clear,
    input  logic                       i_start,
    input  logic                       i_enroll,
    input  logic                       i_powered,
    output logic                       o_finish,
    output logic                       o_word_valid,
    output logic    [  PUF_WORD_W-1:0] o_word,
    output logic    [2*PUF_WORD_W-1:0] o_word_cls,
    input  logic                       i_word_ready,
    output logic                       o_window_fail,
    output logic                       o_class0_fail,
    output logic                       o_ent_req,
    input  logic                       i_ent_ack,
    input  logic    [            31:0] i_ent_data,
    output logic    [  RO_GROUP_W-1:0] o_ro_group,
    output logic                       o_ro_run,
    output logic                       o_ro_cs,
    output logic    [   RO_PAIR_W-1:0] o_ro_pair,
    input  logic    [   RO_DATA_W-1:0] i_ro_rdata,
    output logic                       o_busy,
    output logic                       o_fsm_err
);

  typedef enum int unsigned {
    R_IDLE  = 0,
    R_POWER = 1,
    R_RUN   = 2,
    R_STOP  = 3,
    R_READ  = 4,
    R_GAP   = 5,
    R_DRAIN = 6
  } ro_state_e;
  localparam int unsigned NUM_R = 7;
  localparam logic [NUM_R-1:0] FSM_IDLE = NUM_R'(1) << R_IDLE;

  localparam int unsigned TIMER_W = RO_GATE_MAX;
  localparam int unsigned MEASURE_INDEX_W = $clog2(RO_MEASURES);
  localparam int unsigned DIFF_W = RO_COUNT_W + 1;
  localparam int unsigned SCALED_W = RO_COUNT_W + RO_FRAC_W - RO_GATE_MIN;
  localparam int unsigned CLS_W = 2 * PUF_WORD_W;

  // The first read goes out the cycle after the stop wait ends, so the wait is one
  // cycle shorter than RO_STOP. The gap holds the next run two cycles off the last read.
  localparam logic [TIMER_W-1:0] STOP_LAST = TIMER_W'(RO_STOP - 2);
  localparam logic [TIMER_W-1:0] GAP_LAST = TIMER_W'(1);
  localparam logic [RO_PAIR_W-1:0] LAST_PAIR = RO_PAIR_W'(PAIRS - 1);
  localparam logic [RO_GROUP_W-1:0] LAST_GROUP = RO_GROUP_W'(GROUPS - 1);
  localparam logic [MEASURE_INDEX_W-1:0] LAST_MEASURE = MEASURE_INDEX_W'(RO_MEASURES - 1);
  localparam logic [RO_COUNT_W-1:0] COUNT_FULL = '1;
  localparam logic [RO_GATE_W-1:0] GATE_MIN = RO_GATE_W'(RO_GATE_MIN);
  localparam logic [RO_GATE_W-1:0] GATE_MAX = RO_GATE_W'(RO_GATE_MAX);

  logic [NUM_R-1:0] fsm_r;
  logic [NUM_R-1:0] fsm_nxt;

  // Sequencing
  logic [TIMER_W-1:0] timer_r;
  logic [TIMER_W-1:0] timer_nxt;
  logic enroll_r;
  logic enroll_nxt;
  logic [TIMER_W-1:0] run_last_r;
  logic [TIMER_W-1:0] run_last_nxt;
  logic [RO_GATE_W-1:0] shift_r;
  logic [RO_GATE_W-1:0] shift_nxt;
  logic [RO_GROUP_W-1:0] group_r;
  logic [RO_GROUP_W-1:0] group_nxt;
  logic [MEASURE_INDEX_W-1:0] measure_r;
  logic [MEASURE_INDEX_W-1:0] measure_nxt;
  logic [RO_PAIR_W-1:0] read_ptr_r;
  logic [RO_PAIR_W-1:0] read_ptr_nxt;

  // Array port
  logic [RO_GROUP_W-1:0] group_out_r;
  logic [RO_GROUP_W-1:0] group_out_nxt;
  logic cs_r;
  logic [RO_PAIR_W-1:0] pair_r;
  logic cs_final_r;
  logic cs_end_r;

  // Read data pipeline: port, count, difference, sum
  logic capture_r;
  logic [RO_PAIR_W-1:0] capture_pair_r;
  logic capture_final_r;
  logic finish_r;
  logic count_valid_r;
  logic [RO_DATA_W-1:0] count_r;
  logic [RO_PAIR_W-1:0] count_pair_r;
  logic count_final_r;
  logic diff_valid_r;
  logic [DIFF_W-1:0] diff_r;
  logic [DIFF_W-1:0] diff_nxt;
  logic [RO_PAIR_W-1:0] diff_pair_r;
  logic diff_final_r;
  logic total_valid_r;
  logic [RO_SUM_W-1:0] total_r;
  logic [RO_SUM_W-1:0] total_nxt;
  logic [RO_PAIR_W-1:0] total_pair_r;
  logic [PAIRS-1:0][RO_SUM_W-1:0] sum_r;
  logic [PAIRS-1:0][RO_SUM_W-1:0] sum_nxt;

  // Word being built, and the output register
  logic [PUF_WORD_W-1:0] bits_r;
  logic [PUF_WORD_W-1:0] bits_nxt;
  logic [PUF_WORD_W-1:0] ties_r;
  logic [PUF_WORD_W-1:0] ties_nxt;
  logic [CLS_W-1:0] cls_r;
  logic [CLS_W-1:0] cls_nxt;
  logic built_r;
  logic built_nxt;
  logic tie_done_r;
  logic tie_done_nxt;
  logic ent_req_r;
  logic ent_req_nxt;
  logic out_valid_r;
  logic out_valid_nxt;
  logic [PUF_WORD_W-1:0] out_word_r;
  logic [PUF_WORD_W-1:0] out_word_nxt;
  logic [CLS_W-1:0] out_cls_r;
  logic [CLS_W-1:0] out_cls_nxt;

  // Health flags
  logic window_fail_r;
  logic window_fail_nxt;
  logic [RO_CLASS0_W-1:0] class0_r;
  logic [RO_CLASS0_W-1:0] class0_nxt;
  logic class0_fail_r;
  logic class0_fail_nxt;

  logic start;
  logic [RO_GATE_W-1:0] gate;
  logic group_end;
  logic readout_end;
  logic run_over;
  logic stop_over;
  logic gap_over;
  logic slot_free;
  logic issue;
  logic last_issue;
  logic last_read;
  logic timed;
  logic timer_keep;
  logic pipe_busy;
  logic drained;
  logic finished;
  logic [RO_COUNT_W-1:0] count_a;
  logic [RO_COUNT_W-1:0] count_b;
  logic greater;
  logic outside_a;
  logic outside_b;
  logic [RO_SUM_W-1:0] sum_head;
  logic [RO_SUM_W-1:0] sum_new;
  logic positive;
  logic tie;
  logic [CLASS_W-1:0] bit_class;
  logic compare_write;
  logic class_write;
  logic last_write;
  logic ent_take;
  logic word_done;
  logic move;

  // A count fails when saturated or when, scaled to counts per gate cycle, it lies
  // outside the window
  function automatic logic outside(
      input logic [RO_COUNT_W-1:0] count, input logic [RO_GATE_W-1:0] shift,
      input logic [RO_WINDOW_W-1:0] low, input logic [RO_WINDOW_W-1:0] high);
    logic [SCALED_W-1:0] scaled;
    scaled = SCALED_W'(count) << shift;
    return (count == COUNT_FULL) || (scaled < SCALED_W'(low)) || (scaled > SCALED_W'(high));
  endfunction

  // Control state flops
  igp_flop #(
      .WIDTH      (NUM_R),
      .RESET_VALUE(FSM_IDLE)
  ) u_fsm (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (fsm_nxt),
      .o_q    (fsm_r)
  );

  // Only the RO fields are used here
  logic unused_cfg;
  assign unused_cfg = ^{
      i_cfg.nvm_base,
      i_cfg.bus_retry,
      i_cfg.pwr_timeout,
      i_cfg.pwr_settle,
      i_cfg.pwr_off,
      i_cfg.health_hw_min,
      i_cfg.health_hw_max,
      i_cfg.health_stuck,
      i_cfg.age_enable,
      i_cfg.age_dwell,
      i_cfg.ro_source
  };

  // Keep the gate exponent in range. The register refuses other values, and the
  // timer and the scaling are sized for this range.
  always_comb begin
    gate = i_cfg.ro_gate;
    if (gate < GATE_MIN) begin
      gate = GATE_MIN;
    end else if (gate > GATE_MAX) begin
      gate = GATE_MAX;
    end
  end

  // Decode events
  assign start = fsm_r[R_IDLE] && i_start;
  assign group_end = !enroll_r || (measure_r == LAST_MEASURE);
  assign readout_end = group_end && (group_r == LAST_GROUP);
  assign run_over = (timer_r == run_last_r);
  assign stop_over = (timer_r >= STOP_LAST);
  assign gap_over = (timer_r >= GAP_LAST);
  assign issue = fsm_r[R_READ] && i_powered && !i_clear;
  assign last_issue = issue && (read_ptr_r == LAST_PAIR);
  assign last_read = cs_r && (pair_r == LAST_PAIR);
  assign pipe_busy = cs_r || capture_r || count_valid_r || diff_valid_r || total_valid_r;
  assign drained = !pipe_busy && !built_r && !out_valid_r;
  assign finished = fsm_r[R_DRAIN] && drained;

  // The measurement that completes a word reads only once the previous word has
  // left the build registers, so an untaken word stalls it here
  assign slot_free = !group_end || !built_r;

  // Step through power-up, run, stop wait, reads and gap, one measurement at a time
  always_comb begin
    fsm_nxt = '0;
    if (fsm_r[R_IDLE]) begin
      if (i_start) begin
        fsm_nxt[R_POWER] = 1'b1;
      end else begin
        fsm_nxt[R_IDLE] = 1'b1;
      end
    end
    if (fsm_r[R_POWER]) begin
      if (i_powered) begin
        fsm_nxt[R_RUN] = 1'b1;
      end else begin
        fsm_nxt[R_POWER] = 1'b1;
      end
    end
    if (fsm_r[R_RUN]) begin
      if (run_over) begin
        fsm_nxt[R_STOP] = 1'b1;
      end else begin
        fsm_nxt[R_RUN] = 1'b1;
      end
    end
    if (fsm_r[R_STOP]) begin
      if (stop_over && slot_free) begin
        fsm_nxt[R_READ] = 1'b1;
      end else begin
        fsm_nxt[R_STOP] = 1'b1;
      end
    end
    if (fsm_r[R_READ]) begin
      if (last_issue && readout_end) begin
        fsm_nxt[R_DRAIN] = 1'b1;
      end else if (last_issue) begin
        fsm_nxt[R_GAP] = 1'b1;
      end else begin
        fsm_nxt[R_READ] = 1'b1;
      end
    end
    if (fsm_r[R_GAP]) begin
      if (gap_over && i_powered) begin
        fsm_nxt[R_RUN] = 1'b1;
      end else begin
        fsm_nxt[R_GAP] = 1'b1;
      end
    end
    if (fsm_r[R_DRAIN]) begin
      if (drained) begin
        fsm_nxt[R_IDLE] = 1'b1;
      end else begin
        fsm_nxt[R_DRAIN] = 1'b1;
      end
    end
    if (i_clear) begin
      fsm_nxt = FSM_IDLE;
    end
  end

  // Time the run, the stop wait and the gap. The timer holds at its top while a
  // wait is stretched.
  assign timed = fsm_r[R_RUN] || fsm_r[R_STOP] || fsm_r[R_GAP];
  assign timer_keep = timed && (fsm_nxt == fsm_r);

  always_comb begin
    timer_nxt = '0;
    if (timer_keep) begin
      timer_nxt = (timer_r == '1) ? timer_r : timer_r + 1'b1;
    end
  end

  // Sample the mode and the gate length at the start
  always_comb begin
    enroll_nxt = enroll_r;
    run_last_nxt = run_last_r;
    shift_nxt = shift_r;
    if (i_clear) begin
      enroll_nxt = 1'b0;
      run_last_nxt = '0;
      shift_nxt = '0;
    end else if (start) begin
      enroll_nxt = i_enroll;
      run_last_nxt = TIMER_W'((1 << gate) - 1);
      shift_nxt = RO_GATE_W'(RO_FRAC_W - 32'(gate));
    end
  end

  // Advance pair, measurement and group with the reads
  always_comb begin
    group_nxt = group_r;
    measure_nxt = measure_r;
    read_ptr_nxt = read_ptr_r;
    if (i_clear || start) begin
      group_nxt = '0;
      measure_nxt = '0;
      read_ptr_nxt = '0;
    end else if (last_issue) begin
      read_ptr_nxt = '0;
      if (readout_end) begin
        group_nxt   = '0;
        measure_nxt = '0;
      end else if (group_end) begin
        group_nxt   = group_r + 1'b1;
        measure_nxt = '0;
      end else begin
        measure_nxt = measure_r + 1'b1;
      end
    end else if (issue) begin
      read_ptr_nxt = read_ptr_r + 1'b1;
    end
  end

  // Show the group from the run rise to the read of the last pair
  always_comb begin
    group_out_nxt = group_out_r;
    if (i_clear) begin
      group_out_nxt = '0;
    end else if (fsm_nxt[R_RUN] && !fsm_r[R_RUN]) begin
      group_out_nxt = group_r;
    end else if (last_read) begin
      group_out_nxt = '0;
    end
  end

  // Split each count pair, and check both counts against the window
  assign count_a = count_r[RO_COUNT_W-1:0];
  assign count_b = count_r[RO_DATA_W-1:RO_COUNT_W];
  assign greater = (count_a > count_b);
  assign outside_a = outside(count_a, shift_r, i_cfg.ro_window_min, i_cfg.ro_window_max);
  assign outside_b = outside(count_b, shift_r, i_cfg.ro_window_min, i_cfg.ro_window_max);

  // Form the difference for the sums, in an enroll only
  assign diff_nxt = (count_valid_r && enroll_r && !i_clear) ?
      {1'b0, count_a} - {1'b0, count_b} : '0;

  // Add the difference to the head sum and rotate. Every measurement of an enroll
  // reads all pairs in order, so the head always holds the sum of the pair in the
  // difference slot. The last measurement of a group hands the sum on and leaves zero
  // behind.
  assign sum_head = sum_r[0];
  assign sum_new = sum_head + {{(RO_SUM_W - DIFF_W) {diff_r[DIFF_W-1]}}, diff_r};

  always_comb begin
    sum_nxt   = sum_r;
    total_nxt = '0;
    if (i_clear) begin
      sum_nxt = '0;
    end else if (diff_valid_r) begin
      sum_nxt = {diff_final_r ? RO_SUM_W'(0) : sum_new, sum_r[PAIRS-1:1]};
      if (diff_final_r) begin
        total_nxt = sum_new;
      end
    end
  end

  // Classify the finished sum
  igp_puf_ro_class u_class (
      .i_sum     (total_r),
      .i_shift   (shift_r),
      .i_t1      (i_cfg.ro_t1),
      .i_t2      (i_cfg.ro_t2),
      .i_t3      (i_cfg.ro_t3),
      .o_positive(positive),
      .o_tie     (tie),
      .o_class   (bit_class)
  );

  // Write the word bits: compare results in a reconstruct, signs and classes in an
  // enroll, then fold the tie word into the tied bits
  assign compare_write = count_valid_r && !enroll_r;
  assign class_write = total_valid_r;
  assign last_write = (compare_write && (count_pair_r == LAST_PAIR)) ||
      (class_write && (total_pair_r == LAST_PAIR));
  assign ent_take = ent_req_r && i_ent_ack;
  assign word_done = built_r && (!enroll_r || tie_done_r);
  assign move = word_done && (!out_valid_r || i_word_ready) && !i_clear;

  always_comb begin
    bits_nxt = bits_r;
    ties_nxt = ties_r;
    cls_nxt = cls_r;
    built_nxt = built_r;
    tie_done_nxt = tie_done_r;
    if (i_clear || move) begin
      bits_nxt = '0;
      ties_nxt = '0;
      cls_nxt = '0;
      built_nxt = 1'b0;
      tie_done_nxt = 1'b0;
    end else begin
      if (compare_write) begin
        bits_nxt[count_pair_r] = greater;
      end
      if (class_write) begin
        bits_nxt[total_pair_r] = positive;
        ties_nxt[total_pair_r] = tie;
        cls_nxt[2*total_pair_r+:CLASS_W] = bit_class;
      end
      if (last_write) begin
        built_nxt = 1'b1;
      end
      if (ent_take) begin
        bits_nxt = bits_r | (ties_r & i_ent_data);
        ties_nxt = '0;
        tie_done_nxt = 1'b1;
      end
    end
  end

  // Ask for the tie word once the enroll word is built, and hold the request until
  // the acknowledge
  assign ent_req_nxt = !i_clear && enroll_r && built_r && !tie_done_r && !ent_take;

  // Hand the word on, holding it until it is taken
  always_comb begin
    out_valid_nxt = 1'b0;
    out_word_nxt  = '0;
    out_cls_nxt   = '0;
    if (move) begin
      out_valid_nxt = 1'b1;
      out_word_nxt  = bits_r;
      out_cls_nxt   = cls_r;
    end else if (out_valid_r && !i_word_ready && !i_clear) begin
      out_valid_nxt = 1'b1;
      out_word_nxt  = out_word_r;
      out_cls_nxt   = out_cls_r;
    end
  end

  // Collect the health flags, the class 0 limit once the last word is taken
  always_comb begin
    window_fail_nxt = window_fail_r;
    class0_nxt = class0_r;
    class0_fail_nxt = class0_fail_r;
    if (i_clear || start) begin
      window_fail_nxt = 1'b0;
      class0_nxt = '0;
      class0_fail_nxt = 1'b0;
    end else if (finished) begin
      class0_nxt = '0;
      class0_fail_nxt = enroll_r && (class0_r > i_cfg.ro_class0_max);
    end else begin
      if (count_valid_r && (outside_a || outside_b)) begin
        window_fail_nxt = 1'b1;
      end
      if (class_write && (bit_class == '0)) begin
        class0_nxt = class0_r + 1'b1;
      end
    end
  end

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timer_r <= '0;
      enroll_r <= 1'b0;
      run_last_r <= '0;
      shift_r <= '0;
      group_r <= '0;
      measure_r <= '0;
      read_ptr_r <= '0;
      group_out_r <= '0;
      cs_r <= 1'b0;
      pair_r <= '0;
      cs_final_r <= 1'b0;
      cs_end_r <= 1'b0;
      capture_r <= 1'b0;
      capture_pair_r <= '0;
      capture_final_r <= 1'b0;
      finish_r <= 1'b0;
      count_valid_r <= 1'b0;
      count_r <= '0;
      count_pair_r <= '0;
      count_final_r <= 1'b0;
      diff_valid_r <= 1'b0;
      diff_r <= '0;
      diff_pair_r <= '0;
      diff_final_r <= 1'b0;
      total_valid_r <= 1'b0;
      total_r <= '0;
      total_pair_r <= '0;
      sum_r <= '0;
      bits_r <= '0;
      ties_r <= '0;
      cls_r <= '0;
      built_r <= 1'b0;
      tie_done_r <= 1'b0;
      ent_req_r <= 1'b0;
      out_valid_r <= 1'b0;
      out_word_r <= '0;
      out_cls_r <= '0;
      window_fail_r <= 1'b0;
      class0_r <= '0;
      class0_fail_r <= 1'b0;
    end else begin
      timer_r <= timer_nxt;
      enroll_r <= enroll_nxt;
      run_last_r <= run_last_nxt;
      shift_r <= shift_nxt;
      group_r <= group_nxt;
      measure_r <= measure_nxt;
      read_ptr_r <= read_ptr_nxt;
      group_out_r <= group_out_nxt;
      cs_r <= issue;
      pair_r <= issue ? read_ptr_r : '0;
      cs_final_r <= issue && group_end;
      cs_end_r <= issue && readout_end;
      capture_r <= cs_r && !i_clear;
      capture_pair_r <= (cs_r && !i_clear) ? pair_r : '0;
      capture_final_r <= cs_r && cs_final_r && !i_clear;
      finish_r <= last_read && cs_end_r && !i_clear;
      count_valid_r <= capture_r && !i_clear;
      count_r <= (capture_r && !i_clear) ? i_ro_rdata : '0;
      count_pair_r <= (capture_r && !i_clear) ? capture_pair_r : '0;
      count_final_r <= capture_r && capture_final_r && !i_clear;
      diff_valid_r <= count_valid_r && enroll_r && !i_clear;
      diff_r <= diff_nxt;
      diff_pair_r <= (count_valid_r && enroll_r && !i_clear) ? count_pair_r : '0;
      diff_final_r <= count_valid_r && enroll_r && count_final_r && !i_clear;
      total_valid_r <= diff_valid_r && diff_final_r && !i_clear;
      total_r <= total_nxt;
      total_pair_r <= (diff_valid_r && diff_final_r && !i_clear) ? diff_pair_r : '0;
      sum_r <= sum_nxt;
      bits_r <= bits_nxt;
      ties_r <= ties_nxt;
      cls_r <= cls_nxt;
      built_r <= built_nxt;
      tie_done_r <= tie_done_nxt;
      ent_req_r <= ent_req_nxt;
      out_valid_r <= out_valid_nxt;
      out_word_r <= out_word_nxt;
      out_cls_r <= out_cls_nxt;
      window_fail_r <= window_fail_nxt;
      class0_r <= class0_nxt;
      class0_fail_r <= class0_fail_nxt;
    end
  end

  // Outputs
  assign o_ro_run = fsm_r[R_RUN];
  assign o_ro_cs = cs_r;
  assign o_ro_pair = pair_r;
  assign o_ro_group = group_out_r;
  assign o_finish = finish_r;
  assign o_word_valid = out_valid_r;
  assign o_word = out_word_r;
  assign o_word_cls = out_cls_r;
  assign o_ent_req = ent_req_r;
  assign o_window_fail = window_fail_r;
  assign o_class0_fail = class0_fail_r;
  assign o_busy = !fsm_r[R_IDLE];
  assign o_fsm_err = !$onehot(fsm_r);

`ifndef SYNTHESIS
  localparam int unsigned SEEN_W = TIMER_W + 1;

  initial begin
    a_size : assert ((PAIRS >= 2) && (PAIRS <= RO_PAIRS) && (GROUPS >= 1) && (GROUPS <= RO_GROUPS));
  end

  // Watch the array port independently: the gate length from the start, the run's
  // length, the low cycles since it fell, the reads since it rose
  logic [SEEN_W-1:0] gate_len_r;
  logic [SEEN_W-1:0] high_run_r;
  logic [SEEN_W-1:0] low_run_r;
  logic [RO_PAIR_W:0] reads_seen_r;
  logic measured_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_len_r <= '0;
      high_run_r <= '0;
      low_run_r <= '0;
      reads_seen_r <= '0;
      measured_r <= 1'b0;
    end else begin
      if (start && !i_clear) begin
        gate_len_r <= SEEN_W'(1) << gate;
      end
      high_run_r <= o_ro_run ? high_run_r + 1'b1 : '0;
      if (o_ro_run) begin
        low_run_r <= '0;
      end else if (low_run_r != '1) begin
        low_run_r <= low_run_r + 1'b1;
      end
      if (o_ro_run) begin
        reads_seen_r <= '0;
      end else if (o_ro_cs) begin
        reads_seen_r <= reads_seen_r + 1'b1;
      end
      if (i_clear || start) begin
        measured_r <= 1'b0;
      end else if (o_ro_run) begin
        measured_r <= 1'b1;
      end else if (o_ro_cs && (o_ro_pair == LAST_PAIR)) begin
        measured_r <= 1'b0;
      end
    end
  end

  // The run lasts exactly 2^e cycles unless a clear cuts it
  a_run_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) && $fell(
      o_ro_run
  ) && !$past(
      i_clear
  ) |-> (high_run_r == gate_len_r));

  a_run_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ro_run |-> (high_run_r < gate_len_r));

  // Reads come after a run and its stop time, while powered, and never with the run
  a_read_measured :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ro_cs |-> measured_r && (low_run_r >= SEEN_W'(RO_STOP)));

  a_read_powered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && o_ro_cs |-> $past(i_powered));

  a_run_cs_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_ro_run && o_ro_cs));

  // Each pair is read once per measurement, in order, and all before the next run
  a_read_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ro_cs |-> ({1'b0, o_ro_pair} == reads_seen_r) && (reads_seen_r < (RO_PAIR_W + 1)'(PAIRS)));

  a_reads_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && $rose(o_ro_run) |-> !measured_r);

  a_readout_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finished |-> !measured_r);

  // The next run waits two cycles after the last read
  a_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && $past(o_ro_cs) |-> !o_ro_run);

  // The group holds from the run rise to the last read, and the pair shows only with a read
  a_group_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && (o_ro_run || measured_r) && !$rose(
      o_ro_run
  ) && !$past(
      i_clear
  ) |-> $stable(
      o_ro_group
  ));

  a_pair_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_ro_cs |-> (o_ro_pair == '0));

  // Counts, differences, sums, compare results, tie bits and words are zero outside
  // a readout, outside their pipeline slot and after a clear
  a_idle_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fsm_r[R_IDLE] |-> (count_r == '0) && (diff_r == '0) && (total_r == '0) && (sum_r == '0) &&
      (bits_r == '0) && (ties_r == '0) && (cls_r == '0) && (out_word_r == '0) &&
      (out_cls_r == '0));

  a_slot_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (count_valid_r || (count_r == '0)) && (diff_valid_r || (diff_r == '0)) &&
      (total_valid_r || (total_r == '0)));

  a_sums_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !enroll_r |-> (sum_r == '0));

  a_clear_zeroes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_clear |=> (count_r == '0) && (diff_r == '0) && (total_r == '0) && (sum_r == '0) &&
      (bits_r == '0) && (ties_r == '0) && (cls_r == '0));

  a_clear_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_clear |=> !o_ro_run && !o_ro_cs && (o_ro_pair == '0) && (o_ro_group == '0) &&
      !o_finish && !o_word_valid && (o_word == '0) && (o_word_cls == '0) && !o_ent_req &&
      !o_window_fail && !o_class0_fail && !o_busy);

  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fsm_r[R_IDLE] |-> !o_ro_run && !o_ro_cs && (o_ro_group == '0) && !o_finish &&
      !o_word_valid && !o_ent_req);

  // Count the rotations of the sums to know the pair at the head
  logic [RO_PAIR_W-1:0] head_pair_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      head_pair_r <= '0;
    end else if (diff_valid_r) begin
      head_pair_r <= (head_pair_r == LAST_PAIR) ? '0 : head_pair_r + 1'b1;
    end
  end

  // The head sum belongs to the pair in the difference slot, and the sums are back in
  // pair order between measurements
  a_sum_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      diff_valid_r |-> (diff_pair_r == head_pair_r));

  a_sum_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (fsm_r[R_STOP] || fsm_r[R_IDLE]) |-> (head_pair_r == '0));

  // No sum overflows
  a_sum_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) diff_valid_r |-> ($signed(
      {sum_head[RO_SUM_W-1], sum_head}
  ) + $signed(
      {{(RO_SUM_W + 1 - DIFF_W) {diff_r[DIFF_W-1]}}, diff_r}
  ) == $signed(
      {sum_new[RO_SUM_W-1], sum_new}
  )));

  a_class0_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (class_write && (bit_class == '0)) |-> (class0_r != '1));

  // A word in the build registers is never written over, and the output word holds
  // until taken
  a_build_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (compare_write || class_write) |-> !built_r);

  // A reset held low for one edge only rises before the assertions run at that edge.
  // Disable iff then misses it while the antecedent samples the state before reset, so
  // the antecedent checks the reset as well.
  a_word_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_word_valid && !i_word_ready && !i_clear |=> o_word_valid && $stable(
      o_word
  ) && $stable(
      o_word_cls
  ));

  a_word_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_word_valid |-> (o_word == '0) && (o_word_cls == '0));

  a_word_cls_recon :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !enroll_r |-> (o_word_cls == '0));

  // The tie request holds until acknowledged, in an enroll only
  a_ent_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_ent_req && !i_ent_ack && !i_clear |=> o_ent_req);

  a_ent_enroll :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ent_req |-> enroll_r && built_r);

  // The finish is one pulse, after the last read of the readout
  a_finish_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_finish |=> !o_finish);

  a_finish_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) && o_finish |-> $past(
      o_ro_cs && (o_ro_pair == LAST_PAIR)
  ) && fsm_r[R_DRAIN]);
`endif

endmodule
