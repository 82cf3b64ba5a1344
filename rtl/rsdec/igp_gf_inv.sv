// Pipelined GF(2^M) inverse

module igp_gf_inv
  import igp_rs_pkg::*;
#(
    parameter int unsigned M = 6,
    parameter int unsigned POLY = 'h43
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_clear,
    input  logic [M-1:0] i_a,
    output logic [M-1:0] o_inv
);

  // a^(2^M - 2) as M - 2 square-multiply steps, so zero maps to zero
  localparam int unsigned STEPS = M - 2;
  localparam int unsigned STAGES = gf_inv_latency(M);

  // Columns of the squaring map, column i = alpha^(2i)
  function automatic logic [M-1:0][M-1:0] square_columns();
    for (int unsigned i = 0; i < M; i++) begin
      square_columns[i] = M'(gf_alpha_pow(M, POLY, 2 * i));
    end
  endfunction

  localparam logic [M-1:0][M-1:0] SQUARE_COLUMNS = square_columns();

  function automatic logic [M-1:0] square(logic [M-1:0] value);
    logic [M-1:0] acc;
    acc = '0;
    for (int unsigned i = 0; i < M; i++) begin
      if (value[i]) begin
        acc ^= SQUARE_COLUMNS[i];
      end
    end
    return acc;
  endfunction

  for (genvar g = 0; g < STAGES; g++) begin : g_stage
    localparam int unsigned STAGE = 32'(g);
    localparam bit HAS_SECOND = (2 * STAGE + 1) < STEPS;
    localparam bit HAS_NEXT = (STAGE + 1) < STAGES;

    logic [M-1:0] base_in;
    logic [M-1:0] power_in;
    logic [M-1:0] first;
    logic [M-1:0] second;
    logic [M-1:0] power_r;

    if (g == 0) begin : g_head
      assign base_in  = i_a;
      assign power_in = i_a;
    end else begin : g_chain
      assign base_in  = g_stage[g-1].g_carry.base_r;
      assign power_in = g_stage[g-1].power_r;
    end

    // Square and multiply twice per stage
    igp_gf_mul #(
        .M   (M),
        .POLY(POLY)
    ) u_first_mul (
        .i_a(square(power_in)),
        .i_b(base_in),
        .o_p(first)
    );

    if (HAS_SECOND) begin : g_second
      igp_gf_mul #(
          .M   (M),
          .POLY(POLY)
      ) u_second_mul (
          .i_a(square(first)),
          .i_b(base_in),
          .o_p(second)
      );
    end else begin : g_single
      assign second = first;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        power_r <= '0;
      end else if (i_clear) begin
        power_r <= '0;
      end else begin
        power_r <= second;
      end
    end

    // Carry the operand to the next stage
    if (HAS_NEXT) begin : g_carry
      logic [M-1:0] base_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          base_r <= '0;
        end else if (i_clear) begin
          base_r <= '0;
        end else begin
          base_r <= base_in;
        end
      end
    end
  end

  assign o_inv = square(g_stage[STAGES-1].power_r);

endmodule
