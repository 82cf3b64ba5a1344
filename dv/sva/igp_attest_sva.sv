// ATTEST_OUT source and zeroize checks

module igp_attest_sva
  import igp_pkg::*;
(
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_zeroize_active,
    input logic                           i_attest_start,
    input logic                           i_attest_load,
    input logic [         OUT_W-1:0]      i_attest_out,
    input logic [         OUT_W-1:0]      i_pka_out,
    input logic [NUM_PKA_CHECKS-1:0][1:0] i_pka_codes,
    input logic                           i_pka_zeroize,
    input logic                           i_pka_clock_enable
);

  logic codes_good;

  assign codes_good = (i_pka_codes == {NUM_PKA_CHECKS{CODE_GOOD}});

  // Antecedents that span an edge also check the reset, because a reset held low for one
  // edge only has risen again before the assertions run at that edge

  // ATTEST_OUT takes the engine's output register whole with every code good, and
  // otherwise holds or clears
  a_attest_out_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !$stable(
      i_attest_out
  ) && $past(
      i_rst_n
  ) |-> (i_attest_out == '0) || ($past(
      i_attest_load
  ) && $past(
      codes_good
  ) && (i_attest_out == $past(
      i_pka_out
  ))));

  a_attest_load_good :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_attest_load |-> codes_good);

  // A start or a zeroize clears ATTEST_OUT by the next cycle
  a_attest_out_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (i_zeroize_active || i_attest_start) |=> (i_attest_out == '0));

  // The engine takes the zeroize flag itself, and its clock runs while the flag is set
  a_pka_zeroize :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pka_zeroize == i_zeroize_active);

  a_pka_clock_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_zeroize_active |-> i_pka_clock_enable);

  c_attest_loaded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_attest_load && (i_pka_out != '0));

  c_zeroize_clears :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_zeroize_active && (i_attest_out != '0));

endmodule

bind igp_top igp_attest_sva u_attest_sva (
    .i_clk             (i_clk),
    .i_rst_n           (check_rst_n),
    .i_zeroize_active  (zeroize_active),
    .i_attest_start    (u_regs.attest_start),
    .i_attest_load     (u_regs.attest_load),
    .i_attest_out      (u_regs.attest_out_r),
    .i_pka_out         (pka_out),
    .i_pka_codes       (pka_codes),
    .i_pka_zeroize     (u_pka.i_zeroize),
    .i_pka_clock_enable(cg_en[CG_PKA])
);
