// RO measurement proof

module ro_meas_harness
  import igp_pkg::*;
#(
    parameter int unsigned PAIRS = 2
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input config_t                 i_cfg,
    input logic                    i_clear,
    input logic                    i_start,
    input logic                    i_enroll,
    input logic                    i_powered,
    input logic                    i_word_ready,
    input logic                    i_ent_ack,
    input logic    [         31:0] i_ent_data,
    input logic    [RO_DATA_W-1:0] i_ro_rdata
);

  localparam int unsigned GROUPS = 2;
  localparam int unsigned SEEN_W = RO_GATE_MAX + 2;
  localparam logic [RO_PAIR_W-1:0] LAST_PAIR = RO_PAIR_W'(PAIRS - 1);

  logic run;
  logic cs;
  logic busy;
  logic [RO_PAIR_W-1:0] pair;
  logic [RO_GROUP_W-1:0] group;

  igp_puf_ro #(
      .GROUPS(GROUPS),
      .PAIRS (PAIRS)
  ) u_ro (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_clear      (i_clear),
      .i_start      (i_start),
      .i_enroll     (i_enroll),
      .i_powered    (i_powered),
      .o_finish     (),
      .o_word_valid (),
      .o_word       (),
      .o_word_cls   (),
      .i_word_ready (i_word_ready),
      .o_window_fail(),
      .o_class0_fail(),
      .o_ent_req    (),
      .i_ent_ack    (i_ent_ack),
      .i_ent_data   (i_ent_data),
      .o_ro_group   (group),
      .o_ro_run     (run),
      .o_ro_cs      (cs),
      .o_ro_pair    (pair),
      .i_ro_rdata   (i_ro_rdata),
      .o_busy       (busy),
      .o_fsm_err    ()
  );

  // Reset in the first cycle, free afterwards
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // Take the gate length from the configuration at an accepted start, clamped to the
  // package bounds as the front end does
  logic [RO_GATE_W-1:0] gate;

  always_comb begin
    gate = i_cfg.ro_gate;
    if (gate < RO_GATE_W'(RO_GATE_MIN)) begin
      gate = RO_GATE_W'(RO_GATE_MIN);
    end else if (gate > RO_GATE_W'(RO_GATE_MAX)) begin
      gate = RO_GATE_W'(RO_GATE_MAX);
    end
  end

  // Watch the port: the run's length so far, the low cycles since it fell, the reads
  // since it rose, and whether a measurement still has pairs to read
  logic [SEEN_W-1:0] gate_len_r;
  logic [SEEN_W-1:0] high_r;
  logic [SEEN_W-1:0] low_r;
  logic [RO_PAIR_W:0] reads_r;
  logic measured_r;
  logic run_r;
  logic cs_r;
  logic clear_r;
  logic powered_r;
  logic [RO_GROUP_W-1:0] group_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_len_r <= '0;
      high_r <= '0;
      low_r <= '1;
      reads_r <= '0;
      measured_r <= 1'b0;
      run_r <= 1'b0;
      cs_r <= 1'b0;
      clear_r <= 1'b0;
      powered_r <= 1'b0;
      group_r <= '0;
    end else begin
      if (i_start && !busy && !i_clear) begin
        gate_len_r <= SEEN_W'(1) << gate;
      end
      high_r <= run ? high_r + 1'b1 : '0;
      if (run) begin
        low_r <= '0;
      end else if (low_r != '1) begin
        low_r <= low_r + 1'b1;
      end
      if (run) begin
        reads_r <= '0;
      end else if (cs) begin
        reads_r <= reads_r + 1'b1;
      end
      if (i_clear || (i_start && !busy)) begin
        measured_r <= 1'b0;
      end else if (run) begin
        measured_r <= 1'b1;
      end else if (cs && (pair == LAST_PAIR)) begin
        measured_r <= 1'b0;
      end
      run_r <= run;
      cs_r <= cs;
      clear_r <= i_clear;
      powered_r <= i_powered;
      group_r <= group;
    end
  end

  logic rise;
  logic fall;

  assign rise = run && !run_r;
  assign fall = !run && run_r && !clear_r;

  // The run lasts exactly 2^e cycles unless a clear cuts it
  a_run_length :
  assert property (@(posedge i_clk) init_r || !fall || (high_r == gate_len_r));

  a_run_bound :
  assert property (@(posedge i_clk) init_r || !run || (high_r < gate_len_r));

  // Reads come after the stop time of a measurement and while powered
  a_read_stop :
  assert property (@(posedge i_clk) init_r || !cs || (measured_r && (low_r >= SEEN_W'(RO_STOP))));

  a_read_powered :
  assert property (@(posedge i_clk) init_r || !cs || powered_r);

  a_run_cs_apart :
  assert property (@(posedge i_clk) init_r || !(run && cs));

  // Each pair is read once per measurement, in order, and all before the next run,
  // which waits two cycles after the last read
  a_read_order :
  assert property (@(posedge i_clk) init_r || !cs ||
      (({1'b0, pair} == reads_r) && (reads_r < (RO_PAIR_W + 1)'(PAIRS))));

  a_reads_complete :
  assert property (@(posedge i_clk) init_r || !rise || !measured_r);

  a_gap :
  assert property (@(posedge i_clk) init_r || !cs_r || !run);

  // The group holds from the run rise to the read of the last pair
  a_group_stable :
  assert property (@(posedge i_clk) init_r || !(run || measured_r) || rise || clear_r ||
      (group == group_r));

  // Show a full measurement up to the read of the last pair. At the shortest
  // gate this takes about 1,040 cycles, too deep for a search over free inputs, so the
  // cover task fixes them to one reconstruct.
`ifdef RO_COVER
  always_comb begin
    if (!init_r) begin
      assume (i_rst_n);
      assume (!i_clear);
      assume (i_start);
      assume (!i_enroll);
      assume (i_powered);
      assume (i_word_ready);
      assume (!i_ent_ack);
      assume (i_ent_data == '0);
      assume (i_ro_rdata == '0);
      assume (i_cfg.ro_gate == RO_GATE_W'(RO_GATE_MIN));
    end
  end
`endif

  always_ff @(posedge i_clk) begin
    if (!init_r && i_rst_n) begin
      c_last_read : cover (cs && (pair == LAST_PAIR));
    end
  end

  // Lemmas that close the induction: the front end's timer and read pointer against
  // the port counts above, state by state
  localparam int unsigned S_IDLE = 0;
  localparam int unsigned S_RUN = 2;
  localparam int unsigned S_STOP = 3;
  localparam int unsigned S_READ = 4;
  localparam int unsigned S_GAP = 5;
  localparam int unsigned S_DRAIN = 6;

  logic [6:0] state;
  logic [RO_GATE_MAX-1:0] timer;
  logic [RO_GATE_MAX-1:0] run_last;
  logic [RO_PAIR_W-1:0] read_ptr;
  logic unit_cs;
  logic [RO_PAIR_W-1:0] unit_pair;

  assign state = u_ro.fsm_r;
  assign timer = u_ro.timer_r;
  assign run_last = u_ro.run_last_r;
  assign read_ptr = u_ro.read_ptr_r;
  assign unit_cs = u_ro.cs_r;
  assign unit_pair = u_ro.pair_r;

  a_state_onehot :
  assert property (@(posedge i_clk) init_r || ($countones(state) == 1));

  a_gate_kept :
  assert property (@(posedge i_clk) init_r || state[S_IDLE] ||
      (((SEEN_W'(run_last) + 1'b1) == gate_len_r) && ((gate_len_r == SEEN_W'(1024)) ||
      (gate_len_r == SEEN_W'(2048)) || (gate_len_r == SEEN_W'(4096)))));

  a_run_timer :
  assert property (@(posedge i_clk) init_r || !state[S_RUN] || ((SEEN_W'(timer) == high_r) &&
      (timer <= run_last) && (run_r == (timer != '0)) && (reads_r == '0 || timer == '0)));

  a_stop_timer :
  assert property (@(posedge i_clk) init_r || !state[S_STOP] || ((low_r >= SEEN_W'(timer)) &&
      (run_r == (timer == '0)) && ((timer != '0) || (high_r == gate_len_r)) && (reads_r == '0)));

  a_run_before :
  assert property (@(posedge i_clk) init_r || !run_r || clear_r ||
      (state[S_RUN] && (timer != '0)) || (state[S_STOP] && (timer == '0)));

  a_measured :
  assert property (@(posedge i_clk) init_r || (measured_r == ((state[S_RUN] && (timer != '0)) ||
      state[S_STOP] || state[S_READ] || (unit_cs && (unit_pair == LAST_PAIR)))));

  a_cs_state :
  assert property (@(posedge i_clk) init_r || !unit_cs || state[S_READ] ||
      ((state[S_GAP] || state[S_DRAIN]) && (unit_pair == LAST_PAIR) &&
      ({1'b0, unit_pair} == reads_r)));

  a_read_pointer :
  assert property (@(posedge i_clk) init_r || (state[S_READ] ?
      (((reads_r + (RO_PAIR_W + 1)'(unit_cs)) == {1'b0, read_ptr}) && (read_ptr <= LAST_PAIR) &&
      (low_r >= SEEN_W'(RO_STOP - 1)) && !run_r) : (read_ptr == '0)));

  a_gap_quiet :
  assert property (@(posedge i_clk) init_r || !state[S_GAP] || ((timer == '0) == unit_cs));

endmodule
