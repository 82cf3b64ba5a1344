// Unrolled Trivium steps

module igp_trivium
  import igp_pkg::*;
#(
    parameter int unsigned STEPS = 64
) (
    input  logic [KS_STATE_W-1:0] i_state,
    output logic [KS_STATE_W-1:0] o_state,
    output logic [     STEPS-1:0] o_stream
);

  localparam int unsigned STATE_W = KS_STATE_W;

  // Register ends, Trivium bit s_k at index k - 1
  localparam int unsigned A_LAST = 92;
  localparam int unsigned B_FIRST = 93;
  localparam int unsigned B_LAST = 176;
  localparam int unsigned C_FIRST = 177;
  localparam int unsigned C_LAST = 287;

  // Output taps
  localparam int unsigned S66 = 65;
  localparam int unsigned S93 = 92;
  localparam int unsigned S162 = 161;
  localparam int unsigned S177 = 176;
  localparam int unsigned S243 = 242;
  localparam int unsigned S288 = 287;

  // Feedback taps
  localparam int unsigned S69 = 68;
  localparam int unsigned S91 = 90;
  localparam int unsigned S92 = 91;
  localparam int unsigned S171 = 170;
  localparam int unsigned S175 = 174;
  localparam int unsigned S176 = 175;
  localparam int unsigned S264 = 263;
  localparam int unsigned S286 = 285;
  localparam int unsigned S287 = 286;

  logic [STATE_W-1:0] state;
  logic [  STEPS-1:0] stream;
  logic               t1;
  logic               t2;
  logic               t3;

  always_comb begin
    state  = i_state;
    stream = '0;
    for (int step = 0; step < STEPS; step++) begin
      // Take the output bit before the update
      t1                    = state[S66] ^ state[S93];
      t2                    = state[S162] ^ state[S177];
      t3                    = state[S243] ^ state[S288];
      stream[step]          = t1 ^ t2 ^ t3;

      // Add the nonlinear feedback
      t1                    = t1 ^ (state[S91] & state[S92]) ^ state[S171];
      t2                    = t2 ^ (state[S175] & state[S176]) ^ state[S264];
      t3                    = t3 ^ (state[S286] & state[S287]) ^ state[S69];

      // Shift the three registers
      state[A_LAST:0]       = {state[A_LAST-1:0], t3};
      state[B_LAST:B_FIRST] = {state[B_LAST-1:B_FIRST], t1};
      state[C_LAST:C_FIRST] = {state[C_LAST-1:C_FIRST], t2};
    end
  end

  assign o_state  = state;
  assign o_stream = stream;

endmodule
