# Zeroize wiring check

# Read the whole block
read_slang -DSYNTHESIS -f rtl/igp.f --top igp_top
proc
opt_clean

# Turn ATTEST_OUT into a free input and an output of its next value
select -assert-count 1 w:u_regs.attest_out_r %ci1 t:$dff %i
expose -evert-dff -sep __ w:u_regs.attest_out_r %ci1 t:$dff %i
opt_clean

# Logic between registers, latches and memory read ports around the vault and engine
# clears, their clocks, the ATTEST_OUT clear and the work RAM wipe. Register, latch and
# read port outputs are free in the proofs below.
select -assert-count 1 w:u_alert_pwr.zeroize_r
select -assert-count 1 w:u_alert_pwr.zeroize_start_r
select -assert-count 1 w:g_cg[8].u_cg.u_cell.o_clk
select -assert-count 1 w:g_cg[11].u_cg.u_cell.o_clk
select -assert-count 1 w:u_regs.attest_out_r__d
select -assert-count 1 w:u_vault.fsm_a_r
select -assert-count 1 w:u_vault.sideload_busy
select -assert-count 1 w:u_regs.u_dispatch.i_vault_fsm_busy
select -set wiring w:u_vault.i_zeroize w:u_vault.i_clk %u w:g_cg[8].u_cg.u_cell.i_en %u w:u_pka.i_zeroize %u w:u_pka.i_clk %u w:g_cg[11].u_cg.u_cell.i_en %u w:u_regs.attest_out_r__d %u w:u_wram.i_wipe %u w:u_regs.u_dispatch.i_vault_fsm_busy %u %ci*:-$dff,$dlatch,$memrd_v2

# The vault and engine clear inputs are the zeroize flag itself
sat -prove u_vault.i_zeroize u_alert_pwr.zeroize_r -verify @wiring
sat -prove u_pka.i_zeroize u_alert_pwr.zeroize_r -verify @wiring

# The vault and the engine run on gated clocks whose enables the flag holds high, test
# enable or not
sat -prove u_vault.i_clk g_cg[8].u_cg.u_cell.o_clk -verify @wiring
sat -set u_alert_pwr.zeroize_r 1 -prove g_cg[8].u_cg.u_cell.i_en 1 -verify @wiring
sat -prove u_pka.i_clk g_cg[11].u_cg.u_cell.o_clk -verify @wiring
sat -set u_alert_pwr.zeroize_r 1 -prove g_cg[11].u_cg.u_cell.i_en 1 -verify @wiring

# ATTEST_OUT takes zero in every flag cycle
sat -set u_alert_pwr.zeroize_r 1 -prove u_regs.attest_out_r__d 0 -verify @wiring

# The first flag cycle starts the work RAM wipe
sat -set u_alert_pwr.zeroize_start_r 1 -prove u_wram.i_wipe 1 -verify @wiring

# The dispatcher's vault busy, which holds the zeroize's drain and end, is the vault's
# control state alone: with that state idle it is low whatever the sideload ports do.
# The vault's clock still runs while its sideload ports are busy.
sat -set u_vault.fsm_a_r 1 -prove u_regs.u_dispatch.i_vault_fsm_busy 0 -verify @wiring
sat -set u_vault.sideload_busy 1 -prove g_cg[8].u_cg.u_cell.i_en 1 -verify @wiring
log zeroize wiring: vault and engine clears, their clock enables, the ATTEST_OUT clear and wipe start follow the flag, and sideload traffic holds neither the drain nor the end
