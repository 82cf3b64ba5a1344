// Command and result queue order proof

module queue_order_harness
  import igp_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_cmd_push,
    input command_t i_cmd_data,
    input logic     i_cmd_pop,
    input logic     i_cmd_flush,
    input logic     i_cmd_pick,
    input logic     i_res_push,
    input result_t  i_res_data,
    input logic     i_res_pop,
    input logic     i_res_pick
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned COUNT_W = 3;

  command_t cmd_head;
  logic cmd_empty;
  logic cmd_full;
  logic [COUNT_W-1:0] cmd_count;
  result_t res_head;
  logic res_empty;
  logic res_full;
  logic [COUNT_W-1:0] res_count;

  igp_cmd_queue #(
      .DEPTH        (DEPTH),
      .QUEUE_COUNT_W(COUNT_W)
  ) u_cmd_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_cmd_push),
      .i_data (i_cmd_data),
      .i_pop  (i_cmd_pop),
      .i_flush(i_cmd_flush),
      .o_head (cmd_head),
      .o_empty(cmd_empty),
      .o_full (cmd_full),
      .o_count(cmd_count)
  );

  igp_result_queue #(
      .DEPTH        (DEPTH),
      .QUEUE_COUNT_W(COUNT_W)
  ) u_result_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_res_push),
      .i_data (i_res_data),
      .i_pop  (i_res_pop),
      .o_head (res_head),
      .o_empty(res_empty),
      .o_full (res_full),
      .o_count(res_count)
  );

  // Reset in the first cycle
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // The writer pushes only into a free entry and the reader pops only a full one
  always_comb begin
    assume (!(i_cmd_push && cmd_full));
    assume (!(i_cmd_pop && cmd_empty));
    assume (!(i_res_push && res_full));
    assume (!(i_res_pop && res_empty));
  end

  // Reference counts
  logic [COUNT_W-1:0] cmd_ref_r;
  logic [COUNT_W-1:0] res_ref_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cmd_flush) begin
      cmd_ref_r <= '0;
    end else begin
      cmd_ref_r <= cmd_ref_r + COUNT_W'(i_cmd_push) - COUNT_W'(i_cmd_pop);
    end
    if (!i_rst_n) begin
      res_ref_r <= '0;
    end else begin
      res_ref_r <= res_ref_r + COUNT_W'(i_res_push) - COUNT_W'(i_res_pop);
    end
  end

  // Track one push chosen by the solver and count the entries ahead of it
  logic cmd_tracking_r;
  logic [COUNT_W-1:0] cmd_ahead_r;
  command_t cmd_tracked_r;
  logic cmd_tracked_popped;

  assign cmd_tracked_popped = cmd_tracking_r && i_cmd_pop && (cmd_ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cmd_flush) begin
      cmd_tracking_r <= 1'b0;
      cmd_ahead_r <= '0;
      cmd_tracked_r <= '0;
    end else if (!cmd_tracking_r && i_cmd_push && i_cmd_pick) begin
      cmd_tracking_r <= 1'b1;
      cmd_ahead_r <= cmd_count - COUNT_W'(i_cmd_pop);
      cmd_tracked_r <= i_cmd_data;
    end else if (cmd_tracked_popped) begin
      cmd_tracking_r <= 1'b0;
    end else if (cmd_tracking_r && i_cmd_pop) begin
      cmd_ahead_r <= cmd_ahead_r - 1'b1;
    end
  end

  logic res_tracking_r;
  logic [COUNT_W-1:0] res_ahead_r;
  result_t res_tracked_r;
  logic res_tracked_popped;

  assign res_tracked_popped = res_tracking_r && i_res_pop && (res_ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_tracking_r <= 1'b0;
      res_ahead_r <= '0;
      res_tracked_r <= '0;
    end else if (!res_tracking_r && i_res_push && i_res_pick) begin
      res_tracking_r <= 1'b1;
      res_ahead_r <= res_count - COUNT_W'(i_res_pop);
      res_tracked_r <= i_res_data;
    end else if (res_tracked_popped) begin
      res_tracking_r <= 1'b0;
    end else if (res_tracking_r && i_res_pop) begin
      res_ahead_r <= res_ahead_r - 1'b1;
    end
  end

  // Count, full and empty follow the reference
  a_cmd_count :
  assert property (@(posedge i_clk) init_r || !i_rst_n || ((cmd_count == cmd_ref_r) &&
      (cmd_full == (cmd_ref_r == COUNT_W'(DEPTH))) && (cmd_empty == (cmd_ref_r == '0))));
  a_res_count :
  assert property (@(posedge i_clk) init_r || !i_rst_n || ((res_count == res_ref_r) &&
      (res_full == (res_ref_r == COUNT_W'(DEPTH))) && (res_empty == (res_ref_r == '0))));

  // The tracked entry stays queued behind exactly the entries pushed before it
  a_cmd_kept :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !cmd_tracking_r ||
      (cmd_ahead_r < cmd_count));
  a_res_kept :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !res_tracking_r ||
      (res_ahead_r < res_count));

  // At the head it shows the data it was pushed with
  a_cmd_order :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !cmd_tracking_r ||
      (cmd_ahead_r != '0) || (cmd_head == cmd_tracked_r));
  a_res_order :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !res_tracking_r ||
      (res_ahead_r != '0) || (res_head == res_tracked_r));

  // Induction strengthening: pointers agree with the count, and the tracked entry is
  // stored where the read pointer will reach it
  logic [1:0] cmd_slot;
  logic [1:0] res_slot;
  assign cmd_slot = u_cmd_queue.read_ptr_r + cmd_ahead_r[1:0];
  assign res_slot = u_result_queue.read_ptr_r + res_ahead_r[1:0];

  a_cmd_pointers :
  assert property (@(posedge i_clk) init_r || !i_rst_n ||
      (u_cmd_queue.write_ptr_r == u_cmd_queue.read_ptr_r + cmd_ref_r[1:0]));
  a_res_pointers :
  assert property (@(posedge i_clk) init_r || !i_rst_n ||
      (u_result_queue.write_ptr_r == u_result_queue.read_ptr_r + res_ref_r[1:0]));
  a_cmd_bound :
  assert property (@(posedge i_clk) init_r || !i_rst_n || (cmd_ref_r <= COUNT_W'(DEPTH)));
  a_res_bound :
  assert property (@(posedge i_clk) init_r || !i_rst_n || (res_ref_r <= COUNT_W'(DEPTH)));
  command_t cmd_stored;
  result_t res_stored;
  always_comb begin
    case (cmd_slot)
      2'd0: cmd_stored = u_cmd_queue.entry_r[0];
      2'd1: cmd_stored = u_cmd_queue.entry_r[1];
      2'd2: cmd_stored = u_cmd_queue.entry_r[2];
      default: cmd_stored = u_cmd_queue.entry_r[3];
    endcase
    case (res_slot)
      2'd0: res_stored = u_result_queue.entry_r[0];
      2'd1: res_stored = u_result_queue.entry_r[1];
      2'd2: res_stored = u_result_queue.entry_r[2];
      default: res_stored = u_result_queue.entry_r[3];
    endcase
  end

  a_cmd_stored :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !cmd_tracking_r ||
      (cmd_stored == cmd_tracked_r));
  a_res_stored :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !res_tracking_r ||
      (res_stored == res_tracked_r));

  // Reachability of a full queue and of a tracked entry popped from the back
  always_ff @(posedge i_clk) begin
    if (!init_r && i_rst_n) begin
      c_cmd_full : cover (cmd_full && cmd_tracking_r && (cmd_ahead_r == 2'd3));
      c_cmd_popped : cover (cmd_tracked_popped && i_cmd_push);
      c_res_full : cover (res_full && res_tracking_r && (res_ahead_r == 2'd3));
      c_res_popped : cover (res_tracked_popped && i_res_push);
    end
  end

endmodule
