// Keystream check cover points

module igp_cover_keystream
  import igp_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input logic    i_check_err,
    input logic    i_unseeded_busy,
    input logic    i_zero_step,
    input opcode_e i_opcode,
    input logic    i_in_window
);

  // Where a fault is seen: an enroll, the timed window of a reconstruct, or a derive
  typedef enum logic [1:0] {
    SEEN_OTHER  = 2'd0,
    SEEN_ENROLL = 2'd1,
    SEEN_WINDOW = 2'd2,
    SEEN_DERIVE = 2'd3
  } seen_e;

  // Take every point into flops of its own, which read the bound signals before the
  // edge updates them. Nothing is counted at the first edge, before the flops hold
  // defined values.
  logic armed_r = 1'b0;
  logic zero_new_r;
  logic unseeded_new_r;
  seen_e seen_r;

  always_ff @(posedge i_clk) begin
    armed_r <= 1'b1;
    zero_new_r <= i_rst_n && !i_check_err && i_zero_step;
    unseeded_new_r <= i_rst_n && !i_check_err && i_unseeded_busy;
    if ((i_opcode == OP_RECONSTRUCT) && i_in_window) begin
      seen_r <= SEEN_WINDOW;
    end else if ((i_opcode == OP_ENROLL) && !i_in_window) begin
      seen_r <= SEEN_ENROLL;
    end else if ((i_opcode == OP_DERIVE) && !i_in_window) begin
      seen_r <= SEEN_DERIVE;
    end else begin
      seen_r <= SEEN_OTHER;
    end
  end

  // The first faulty cycle before the flag rises: a step whose used bits are all zero (a
  // zero generator state), and a busy Keccak cycle without a seed (a dropped seeded flag),
  // each in an enroll, inside a reconstruct window and in a derive. The tests that reach
  // them call $assertoff, which in Verilator 5.052 stops every cover property of the
  // model, so these points are a covergroup.
  covergroup keystream_cg @(posedge i_clk);
    zero_state: coverpoint seen_r iff (armed_r && zero_new_r) {
      bins enroll = {SEEN_ENROLL};
      bins reconstruct_window = {SEEN_WINDOW};
      bins derive = {SEEN_DERIVE};
    }
    seeded_dropped: coverpoint seen_r iff (armed_r && unseeded_new_r) {
      bins enroll = {SEEN_ENROLL};
      bins reconstruct_window = {SEEN_WINDOW};
      bins derive = {SEEN_DERIVE};
    }
  endgroup

  keystream_cg keystream_points = new();

endmodule
