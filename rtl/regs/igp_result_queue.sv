// Result queue

module igp_result_queue
  import igp_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned QUEUE_COUNT_W = 3
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_push,
    input  result_t                     i_data,
    input  logic                        i_pop,
    output result_t                     o_head,
    output logic                        o_empty,
    output logic                        o_full,
    output logic    [QUEUE_COUNT_W-1:0] o_count
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  result_t entry_r[DEPTH];
  logic [PTR_W-1:0] write_ptr_r;
  logic [PTR_W-1:0] read_ptr_r;
  logic [QUEUE_COUNT_W-1:0] count_r;

  // Pointers and count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
      count_r     <= '0;
    end else begin
      if (i_push) begin
        write_ptr_r <= write_ptr_r + PTR_W'(1'b1);
      end
      if (i_pop) begin
        read_ptr_r <= read_ptr_r + PTR_W'(1'b1);
      end
      count_r <= count_r + QUEUE_COUNT_W'(i_push) - QUEUE_COUNT_W'(i_pop);
    end
  end

  // Entry storage
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      entry_r[write_ptr_r] <= i_data;
    end
  end

  assign o_head  = entry_r[read_ptr_r];
  assign o_empty = (count_r == '0);
  assign o_full  = (count_r == QUEUE_COUNT_W'(DEPTH));
  assign o_count = count_r;

`ifndef SYNTHESIS
  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full);
  a_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= QUEUE_COUNT_W'(DEPTH));

  // Only the opcodes and status codes of the command set are posted
  a_push_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push |-> (i_data.opcode inside {[OP_ENROLL : OP_MEASURE]}) &&
      (i_data.status <= ST_ERR_RETRY));
  a_count_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (count_r[PTR_W-1:0] == (write_ptr_r - read_ptr_r)));

  // A pop moves the head to the entry pushed after it, a push into an empty queue
  // shows at the head, and a cycle without push or pop changes nothing
  result_t second;
  assign second = entry_r[read_ptr_r+PTR_W'(1'b1)];

  // A reset held low for one edge only rises before the assertions run at that edge.
  // Disable iff then misses it while the antecedent samples the state before reset, so
  // the antecedents below check the reset as well.
  a_pop_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_pop && (count_r > QUEUE_COUNT_W'(1)) |=> (o_head == $past(
      second
  )));
  a_push_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_push && ((count_r == '0) || ((count_r == QUEUE_COUNT_W'(1)) && i_pop)) |=>
      (o_head == $past(
      i_data
  )));
  a_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !i_push && !i_pop |=> $stable(
      count_r
  ) && $stable(
      o_head
  ));
`endif

endmodule
