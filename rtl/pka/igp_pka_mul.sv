// Engine word multiplier

module igp_pka_mul
  import igp_pka_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_clear,
    input  logic [  WORD_W-1:0] i_x,
    input  logic [  WORD_W-1:0] i_y,
    output logic [2*WORD_W-1:0] o_product,
    output logic                o_empty
);

  localparam int unsigned PRODUCT_W = 2 * WORD_W;
  localparam int unsigned X_PART_W = 8;
  localparam int unsigned Y_PART_W = 8;
  localparam int unsigned X_PARTS = WORD_W / X_PART_W;
  localparam int unsigned Y_PARTS = WORD_W / Y_PART_W;
  localparam int unsigned PARTS = X_PARTS * Y_PARTS;
  localparam int unsigned PART_W = X_PART_W + Y_PART_W;
  localparam int unsigned HALF_W = WORD_W / 2;

  typedef logic [PRODUCT_W-1:0] wide_t;

  // Output register: the low half and the lower quarter of the high half as sums, the
  // upper quarter still as two vectors
  typedef struct packed {
    logic [HALF_W-1:0] high_sum;
    logic [HALF_W-1:0] high_carry;
    logic              middle_carry;
    logic [HALF_W-1:0] middle;
    logic [WORD_W-1:0] low;
  } product_t;

  logic [WORD_W-1:0] x_r;
  logic [WORD_W-1:0] y_r;
  logic [PARTS-1:0][PART_W-1:0] part_r;
  logic [PARTS-1:0][PART_W-1:0] part_nxt;
  wide_t sum_nxt;
  wide_t carry_nxt;
  logic [WORD_W:0] low_sum;
  logic [WORD_W-1:0] low_r;
  logic low_carry_r;
  logic [WORD_W-1:0] high_sum_r;
  logic [WORD_W-1:0] high_carry_r;
  logic [HALF_W:0] middle_sum;
  product_t product_r;
  // The product fits 64 bits, so the carry out of its top quarter is always zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HALF_W:0] top_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  // One carry-save step: three vectors in, their sum and carries out
  function automatic logic [1:0][PRODUCT_W-1:0] compress(input wide_t a, input wide_t b,
                                                         input wide_t c);
    logic [1:0][PRODUCT_W-1:0] out;
    out[0] = a ^ b ^ c;
    out[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return out;
  endfunction

  // Register the operands
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      x_r <= '0;
      y_r <= '0;
    end else begin
      x_r <= i_x;
      y_r <= i_y;
    end
  end

  // Form the sixteen 8 x 8 partial products
  always_comb begin
    for (int unsigned high = 0; high < X_PARTS; high++) begin
      for (int unsigned low = 0; low < Y_PARTS; low++) begin
        part_nxt[Y_PARTS*high+low] = PART_W'(x_r[X_PART_W*high+:X_PART_W]) *
            PART_W'(y_r[Y_PART_W*low+:Y_PART_W]);
      end
    end
  end

  // Compress them to a sum and a carry vector in six carry-save levels
  always_comb begin
    wide_t shifted[PARTS];
    logic [1:0][PRODUCT_W-1:0] a;
    logic [1:0][PRODUCT_W-1:0] b;
    logic [1:0][PRODUCT_W-1:0] c;
    logic [1:0][PRODUCT_W-1:0] d;
    logic [1:0][PRODUCT_W-1:0] e;
    logic [1:0][PRODUCT_W-1:0] f;
    logic [1:0][PRODUCT_W-1:0] g;
    logic [1:0][PRODUCT_W-1:0] h;
    logic [1:0][PRODUCT_W-1:0] k;
    logic [1:0][PRODUCT_W-1:0] l;
    logic [1:0][PRODUCT_W-1:0] m;
    logic [1:0][PRODUCT_W-1:0] n;
    logic [1:0][PRODUCT_W-1:0] q;
    logic [1:0][PRODUCT_W-1:0] r;
    for (int unsigned high = 0; high < X_PARTS; high++) begin
      for (int unsigned low = 0; low < Y_PARTS; low++) begin
        shifted[Y_PARTS*high+low] = wide_t'(part_r[Y_PARTS*high+low]) <<
            (X_PART_W * high + Y_PART_W * low);
      end
    end
    a = compress(shifted[0], shifted[1], shifted[2]);
    b = compress(shifted[3], shifted[4], shifted[5]);
    c = compress(shifted[6], shifted[7], shifted[8]);
    d = compress(shifted[9], shifted[10], shifted[11]);
    e = compress(shifted[12], shifted[13], shifted[14]);
    f = compress(a[0], a[1], b[0]);
    g = compress(b[1], c[0], c[1]);
    h = compress(d[0], d[1], e[0]);
    k = compress(f[0], f[1], g[0]);
    l = compress(g[1], h[0], h[1]);
    m = compress(k[0], k[1], l[0]);
    n = compress(l[1], e[1], shifted[15]);
    q = compress(m[0], m[1], n[0]);
    r = compress(q[0], q[1], n[1]);
    sum_nxt = r[0];
    carry_nxt = r[1];
  end

  // Add the low halves of the two vectors in the same cycle, the high halves with the
  // carry in the next. One 64-bit add after the compression misses 80 MHz.
  igp_pka_add #(
      .WIDTH(WORD_W)
  ) u_low_add (
      .i_a    (sum_nxt[WORD_W-1:0]),
      .i_b    (carry_nxt[WORD_W-1:0]),
      .i_carry(1'b0),
      .o_sum  (low_sum)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      part_r <= '0;
      low_r <= '0;
      low_carry_r <= 1'b0;
      high_sum_r <= '0;
      high_carry_r <= '0;
    end else begin
      part_r <= part_nxt;
      low_r <= low_sum[WORD_W-1:0];
      low_carry_r <= low_sum[WORD_W];
      high_sum_r <= sum_nxt[PRODUCT_W-1:WORD_W];
      high_carry_r <= carry_nxt[PRODUCT_W-1:WORD_W];
    end
  end

  // Add the high halves a quarter at a time, the lower quarter before the output
  // register and the upper one behind it, where only the accumulator carry register
  // takes it. A 32-bit add in one cycle was built as a ripple chain that missed the
  // clock.
  igp_pka_add #(
      .WIDTH(HALF_W)
  ) u_middle_add (
      .i_a    (high_sum_r[HALF_W-1:0]),
      .i_b    (high_carry_r[HALF_W-1:0]),
      .i_carry(low_carry_r),
      .o_sum  (middle_sum)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      product_r <= '0;
    end else begin
      product_r.low <= low_r;
      product_r.middle <= middle_sum[HALF_W-1:0];
      product_r.middle_carry <= middle_sum[HALF_W];
      product_r.high_sum <= high_sum_r[WORD_W-1:HALF_W];
      product_r.high_carry <= high_carry_r[WORD_W-1:HALF_W];
    end
  end

  igp_pka_add #(
      .WIDTH(HALF_W)
  ) u_top_add (
      .i_a    (product_r.high_sum),
      .i_b    (product_r.high_carry),
      .i_carry(product_r.middle_carry),
      .o_sum  (top_sum)
  );

  assign o_product = {top_sum[HALF_W-1:0], product_r.middle, product_r.low};
  assign o_empty = (x_r == '0) && (y_r == '0) && (part_r == '0) && (low_r == '0) &&
      !low_carry_r && (high_sum_r == '0) && (high_carry_r == '0) && (product_r == '0);

`ifndef SYNTHESIS
  logic running;
  assign running = i_rst_n && !i_clear;

  // Product of the operands four cycles before
  a_product :
  assert property (@(posedge i_clk) disable iff (!running) $past(
      running
  ) && $past(
      running, 2
  ) && $past(
      running, 3
  ) && $past(
      running, 4
  ) |-> (o_product == PRODUCT_W'($past(
      i_x, 4
  )) * PRODUCT_W'($past(
      i_y, 4
  ))));
`endif

endmodule
