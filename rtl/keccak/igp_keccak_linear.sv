// Keccak theta, rho and pi

module igp_keccak_linear
  import igp_pkg::*;
  import igp_keccak_pkg::*;
(
    input  state_t i_state,
    output state_t o_state
);

  localparam int unsigned COLUMNS = 5;

  logic [COLUMNS-1:0][LANE_W-1:0] parity;
  logic [COLUMNS-1:0][LANE_W-1:0] column_mix;

  function automatic logic [LANE_W-1:0] rotate_left(input logic [LANE_W-1:0] value,
                                                    input int unsigned amount);
    return (value << amount) | (value >> (LANE_W - amount));
  endfunction

  // Theta column parities
  always_comb begin
    for (int x = 0; x < COLUMNS; x++) begin
      parity[x] = i_state[x] ^ i_state[x+5] ^ i_state[x+10] ^ i_state[x+15] ^ i_state[x+20];
    end
    for (int x = 0; x < COLUMNS; x++) begin
      column_mix[x] = parity[(x+COLUMNS-1)%COLUMNS] ^ rotate_left(parity[(x+1)%COLUMNS], 1);
    end
  end

  // Theta, rho and pi: lane (x, y) moves to (y, 2x + 3y)
  always_comb begin
    for (int x = 0; x < COLUMNS; x++) begin
      for (int y = 0; y < COLUMNS; y++) begin
        o_state[y+COLUMNS*((2*x+3*y)%COLUMNS)] =
            rotate_left(i_state[x+COLUMNS*y] ^ column_mix[x], RHO_OFFSET[x+COLUMNS*y]);
      end
    end
  end

endmodule
