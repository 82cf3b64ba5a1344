// Forney error value pipeline

module igp_rs_forney
  import igp_rs_pkg::*;
#(
    parameter int unsigned M = 6,
    parameter int unsigned POLY = 'h43
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_clear,
    input  logic         i_valid,
    input  logic [M-1:0] i_eval,   // Lambda(x)
    input  logic [M-1:0] i_odd,    // x Lambda'(x)
    input  logic [M-1:0] i_omega,  // x Omega(x)
    output logic         o_valid,
    output logic [M-1:0] o_error
);

  localparam int unsigned INV_STAGES = gf_inv_latency(M);

  logic                         valid_r;
  logic                         root_r;
  logic [         M-1:0]        odd_r;
  logic [         M-1:0]        omega_r;

  logic [INV_STAGES-1:0]        valid_delay_r;
  logic [INV_STAGES-1:0]        root_delay_r;
  logic [INV_STAGES-1:0][M-1:0] omega_delay_r;

  logic [         M-1:0]        inverse;
  logic [         M-1:0]        quotient;

  logic                         out_valid_r;
  logic [         M-1:0]        error_r;

  // Register the sums
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      root_r  <= 1'b0;
      odd_r   <= '0;
      omega_r <= '0;
    end else if (i_clear) begin
      valid_r <= 1'b0;
      root_r  <= 1'b0;
      odd_r   <= '0;
      omega_r <= '0;
    end else begin
      valid_r <= i_valid;
      root_r  <= (i_eval == '0);
      odd_r   <= i_odd;
      omega_r <= i_omega;
    end
  end

  // Invert the derivative term
  igp_gf_inv #(
      .M   (M),
      .POLY(POLY)
  ) u_inv (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_a    (odd_r),
      .o_inv  (inverse)
  );

  // Carry the side data alongside the inverse
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_delay_r <= '0;
      root_delay_r  <= '0;
      omega_delay_r <= '0;
    end else if (i_clear) begin
      valid_delay_r <= '0;
      root_delay_r  <= '0;
      omega_delay_r <= '0;
    end else begin
      valid_delay_r[0] <= valid_r;
      root_delay_r[0]  <= root_r;
      omega_delay_r[0] <= omega_r;
      for (int unsigned s = 1; s < INV_STAGES; s++) begin
        valid_delay_r[s] <= valid_delay_r[s-1];
        root_delay_r[s]  <= root_delay_r[s-1];
        omega_delay_r[s] <= omega_delay_r[s-1];
      end
    end
  end

  igp_gf_mul #(
      .M   (M),
      .POLY(POLY)
  ) u_quotient_mul (
      .i_a(omega_delay_r[INV_STAGES-1]),
      .i_b(inverse),
      .o_p(quotient)
  );

  // Keep the value only at a root of Lambda
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      error_r     <= '0;
    end else if (i_clear) begin
      out_valid_r <= 1'b0;
      error_r     <= '0;
    end else begin
      out_valid_r <= valid_delay_r[INV_STAGES-1];
      error_r     <= root_delay_r[INV_STAGES-1] ? quotient : '0;
    end
  end

  assign o_valid = out_valid_r;
  assign o_error = error_r;

endmodule
