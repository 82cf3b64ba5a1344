// Engine carry-select adder

module igp_pka_add #(
    parameter int unsigned WIDTH   = 64,
    parameter int unsigned BLOCK_W = 8
) (
    input  logic [WIDTH-1:0] i_a,
    input  logic [WIDTH-1:0] i_b,
    input  logic             i_carry,
    output logic [  WIDTH:0] o_sum
);

  localparam int unsigned BLOCKS = (WIDTH + BLOCK_W - 1) / BLOCK_W;
  localparam int unsigned PAD_W = BLOCKS * BLOCK_W;

  logic [PAD_W-1:0] a_pad;
  logic [PAD_W-1:0] b_pad;
  // A padded width takes its carry out of the padding, above which nothing is read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PAD_W-1:0] sum_pad;
  logic [ BLOCKS:0] carry;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    a_pad = '0;
    b_pad = '0;
    a_pad[WIDTH-1:0] = i_a;
    b_pad[WIDTH-1:0] = i_b;
  end
  assign carry[0] = i_carry;

  // Form each block for both carries in, and pick one by the carry of the block below.
  // The synthesis builds a carry network as a ripple chain wherever it sees time to
  // spare, and a 64-bit chain then misses 80 MHz at the slow corner, so no carry runs
  // over more than one block.
  for (genvar block = 0; block < BLOCKS; block++) begin : g_block
    logic [BLOCK_W:0] sum_zero;
    logic [BLOCK_W:0] sum_one;

    assign sum_zero = {1'b0, a_pad[BLOCK_W*block+:BLOCK_W]} + {1'b0, b_pad[BLOCK_W*block+:BLOCK_W]};
    assign sum_one = {1'b0, a_pad[BLOCK_W*block+:BLOCK_W]} +
        {1'b0, b_pad[BLOCK_W*block+:BLOCK_W]} + (BLOCK_W + 1)'(1);
    assign sum_pad[BLOCK_W*block+:BLOCK_W] = carry[block] ? sum_one[BLOCK_W-1:0] :
        sum_zero[BLOCK_W-1:0];
    assign carry[block+1] = carry[block] ? sum_one[BLOCK_W] : sum_zero[BLOCK_W];
  end

  if (PAD_W == WIDTH) begin : g_exact
    assign o_sum = {carry[BLOCKS], sum_pad};
  end else begin : g_padded
    assign o_sum = sum_pad[WIDTH:0];
  end

endmodule
