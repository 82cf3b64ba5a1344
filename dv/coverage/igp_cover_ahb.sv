// AHB-Lite manager cover points

module igp_cover_ahb (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_write,
    input logic i_error_first,
    input logic i_burst_end,
    input logic i_retried,
    input logic i_limit,
    input logic i_clear,
    input logic i_in_burst
);

  logic [1:0] event_code;

  // Number the bus events of this cycle
  always_comb begin
    event_code = 2'd0;
    if (i_error_first) begin
      event_code = 2'd1;
    end else if (i_burst_end && i_retried) begin
      event_code = 2'd2;
    end else if (i_limit) begin
      event_code = 2'd3;
    end
  end

  // Take every point into flops of its own, which read the bound signals before the
  // edge updates them. Nothing is counted at the first edge, before the flops hold
  // defined values.
  logic armed_r = 1'b0;
  logic [1:0] event_code_r;
  logic write_r;
  logic clear_read_r;
  logic clear_write_r;

  always_ff @(posedge i_clk) begin
    armed_r <= 1'b1;
    event_code_r <= i_rst_n ? event_code : 2'd0;
    write_r <= i_write;
    clear_read_r <= i_rst_n && i_clear && i_in_burst && !i_write;
    clear_write_r <= i_rst_n && i_clear && i_in_burst && i_write;
  end

  covergroup ahb_event_cg @(posedge i_clk);
    direction: coverpoint write_r iff (armed_r && (event_code_r != 2'd0)) {
      bins read = {1'b0};
      bins write = {1'b1};
    }
    bus_event: coverpoint event_code_r iff (armed_r && (event_code_r != 2'd0)) {
      bins error = {2'd1};
      bins retry_ok = {2'd2};
      bins retry_limit = {2'd3};
    }
    direction_event: cross direction, bus_event;
  endgroup

  ahb_event_cg event_cg = new();

  // A zeroize clears the manager in the middle of a burst
  c_clear_in_read_burst :
  cover property (@(posedge i_clk) armed_r && clear_read_r);

  c_clear_in_write_burst :
  cover property (@(posedge i_clk) armed_r && clear_write_r);

endmodule
