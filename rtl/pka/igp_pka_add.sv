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
  localparam int unsigned LEVELS = (BLOCKS > 1) ? $clog2(BLOCKS) : 1;

  logic [PAD_W-1:0] a_pad;
  logic [PAD_W-1:0] b_pad;
  // A padded width takes its carry out of the padding, above which nothing is read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PAD_W-1:0] sum_pad;
  logic [BLOCKS:0] carry;
  /* verilator lint_on UNUSEDSIGNAL */

  // Carry out of each run of blocks, for a carry in of zero and of one
  logic [LEVELS:0][BLOCKS-1:0] carry_zero;
  logic [LEVELS:0][BLOCKS-1:0] carry_one;

  always_comb begin
    a_pad = '0;
    b_pad = '0;
    a_pad[WIDTH-1:0] = i_a;
    b_pad[WIDTH-1:0] = i_b;
  end

  // Form each block for both carries in, and pick one by the carry into the block.
  // The synthesis builds a carry network as a ripple chain wherever it sees time to
  // spare, and a 64-bit chain then misses 80 MHz at the slow corner, so no carry runs
  // over more than one block, and the block carries come from a prefix tree.
  for (genvar block = 0; block < BLOCKS; block++) begin : g_block
    logic [BLOCK_W:0] sum_zero;
    logic [BLOCK_W:0] sum_one;

    assign sum_zero = {1'b0, a_pad[BLOCK_W*block+:BLOCK_W]} + {1'b0, b_pad[BLOCK_W*block+:BLOCK_W]};
    assign sum_one = {1'b0, a_pad[BLOCK_W*block+:BLOCK_W]} +
        {1'b0, b_pad[BLOCK_W*block+:BLOCK_W]} + (BLOCK_W + 1)'(1);
    assign sum_pad[BLOCK_W*block+:BLOCK_W] = carry[block] ? sum_one[BLOCK_W-1:0] :
        sum_zero[BLOCK_W-1:0];
    assign carry_zero[0][block] = sum_zero[BLOCK_W];
    assign carry_one[0][block] = sum_one[BLOCK_W];
  end

  // Join each run with the run of the same length below it
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    for (genvar block = 0; block < BLOCKS; block++) begin : g_join
      if (block >= (1 << level)) begin : g_low
        assign carry_zero[level+1][block] = carry_zero[level][block] |
            (carry_one[level][block] & carry_zero[level][block-(1<<level)]);
        assign carry_one[level+1][block] = carry_zero[level][block] |
            (carry_one[level][block] & carry_one[level][block-(1<<level)]);
      end else begin : g_keep
        assign carry_zero[level+1][block] = carry_zero[level][block];
        assign carry_one[level+1][block]  = carry_one[level][block];
      end
    end
  end

  // Carry into each block
  assign carry[0] = i_carry;
  for (genvar block = 0; block < BLOCKS; block++) begin : g_carry
    assign carry[block+1] = i_carry ? carry_one[LEVELS][block] : carry_zero[LEVELS][block];
  end

  if (PAD_W == WIDTH) begin : g_exact
    assign o_sum = {carry[BLOCKS], sum_pad};
  end else begin : g_padded
    assign o_sum = sum_pad[WIDTH:0];
  end

endmodule
