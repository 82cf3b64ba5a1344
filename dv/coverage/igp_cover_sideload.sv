// Sideload cover points

module igp_cover_sideload (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [3:0] i_req,
    input logic       i_ack,
    input logic [1:0] i_port,
    input logic       i_zeroize,
    input logic       i_slot_valid,
    input logic       i_exportable,
    input logic       i_bound_here
);

  logic [2:0] outcome;

  // Name the reason of each acknowledge, first reason first
  always_comb begin
    if (i_zeroize) begin
      outcome = 3'd4;
    end else if (!i_slot_valid) begin
      outcome = 3'd1;
    end else if (!i_exportable) begin
      outcome = 3'd2;
    end else if (!i_bound_here) begin
      outcome = 3'd3;
    end else begin
      outcome = 3'd0;
    end
  end

  // Take every point into flops of its own, which read the bound signals before the
  // edge updates them. Nothing is counted at the first edge, before the flops hold
  // defined values.
  logic armed_r = 1'b0;
  logic ack_r;
  logic [1:0] port_r;
  logic [2:0] outcome_r;
  logic four_requests_r;

  always_ff @(posedge i_clk) begin
    armed_r <= 1'b1;
    ack_r <= i_rst_n && i_ack;
    port_r <= i_port;
    outcome_r <= outcome;
    four_requests_r <= i_rst_n && (i_req == 4'hf);
  end

  covergroup sideload_cg @(posedge i_clk);
    port: coverpoint port_r iff (armed_r && ack_r) {
      bins port[] = {[0 : 3]};
    }
    outcome: coverpoint outcome_r iff (armed_r && ack_r) {
      bins key = {3'd0};
      bins empty_slot = {3'd1};
      bins not_exportable = {3'd2};
      bins other_port = {3'd3};
      bins zeroize = {3'd4};
    }
    port_outcome: cross port, outcome;
  endgroup

  sideload_cg outcome_cg = new();

  c_four_requests :
  cover property (@(posedge i_clk) armed_r && four_requests_r);

endmodule
