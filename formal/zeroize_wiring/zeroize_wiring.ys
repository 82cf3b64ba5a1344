# Zeroize wiring check

# Read the whole block
read_slang -DSYNTHESIS -f rtl/igp.f --top igp_top
proc
opt_clean

# Logic between registers and latches around the vault clear, the vault clock and the
# work RAM wipe. Register and latch outputs are free in the proofs below.
select -assert-count 1 w:u_alert_pwr.zeroize_r
select -assert-count 1 w:u_alert_pwr.zeroize_start_r
select -assert-count 1 w:g_cg[8].u_cg.u_cell.o_clk
select -set wiring w:u_vault.i_zeroize w:u_vault.i_clk %u w:g_cg[8].u_cg.u_cell.i_en %u w:u_wram.i_wipe %u %ci*:-$dff,$dlatch

# The vault clear input is the zeroize flag itself
sat -prove u_vault.i_zeroize u_alert_pwr.zeroize_r -verify @wiring

# The vault runs on the gated clock whose enable the flag holds high, test enable or not
sat -prove u_vault.i_clk g_cg[8].u_cg.u_cell.o_clk -verify @wiring
sat -set u_alert_pwr.zeroize_r 1 -prove g_cg[8].u_cg.u_cell.i_en 1 -verify @wiring

# The first flag cycle starts the work RAM wipe
sat -set u_alert_pwr.zeroize_start_r 1 -prove u_wram.i_wipe 1 -verify @wiring
log zeroize wiring: vault clear, vault clock enable and wipe start follow the flag
