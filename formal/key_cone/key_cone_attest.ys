# Key cone check, ATTEST_OUT and the MEASURE result

script formal/key_cone/setup.ys

# Of the listed registers, only the engine's output register feeds ATTEST_OUT's next
# value. The rest of its cone is the load strobe, the start clear and the zeroize flag.
select -assert-count 1 w:u_regs.attest_out_r__d
select -assert-count 1 w:u_regs.attest_out_r__q
select -set attest_in w:u_regs.attest_out_r__d %ci*:-$dff
select -count @attest_in
select -assert-count 1 @attest_in w:u_pka.out_r %i
select -assert-none @attest_in @secret @keys %u %i w:u_pka.out_r %d
log cone check: ATTEST_OUT takes no listed register but the engine's output register

# ATTEST_OUT loads the output register whole, holds, or clears. The SAT steps read the
# logic between registers, latches and memory read ports, whose outputs are free.
select -assert-count 1 w:u_regs.attest_load
select -assert-count 1 w:u_regs.attest_start
select -assert-count 1 w:u_regs.i_zeroize_active
select -set attest_logic w:u_regs.attest_out_r__d w:u_regs.attest_load %u %ci*:-$dff,$dlatch,$memrd_v2
sat -set u_regs.i_rst_n 1 -set u_regs.i_zeroize_active 0 -set u_regs.attest_start 0 -set u_regs.attest_load 1 -prove u_regs.attest_out_r__d u_pka.out_r -verify @attest_logic
sat -set u_regs.i_rst_n 1 -set u_regs.i_zeroize_active 0 -set u_regs.attest_start 0 -set u_regs.attest_load 0 -prove u_regs.attest_out_r__d u_regs.attest_out_r__q -verify @attest_logic
sat -set u_regs.i_zeroize_active 1 -prove u_regs.attest_out_r__d 0 -verify @attest_logic
sat -set u_regs.attest_start 1 -prove u_regs.attest_out_r__d 0 -verify @attest_logic

# A load needs every check code good
sat -set u_regs.attest_load 1 -prove u_regs.i_pka_codes 18'b010101010101010101 -verify @attest_logic
log cone check: ATTEST_OUT loads the output register only with every code good

# The MEASURE result register takes the engine's joined output lanes, which are zero
# unless the engine takes the lanes of a PH_MEASURE operation
select -assert-count 1 w:u_regs.measure_pending_r__d
select -set measure_in w:u_regs.measure_pending_r__d %ci*:-$dff
select -count @measure_in
select -assert-none @measure_in @secret %i w:u_pka.out_lane_r %d
select -set measure_logic w:u_regs.i_measure_lane w:u_regs.i_measure_valid %u %ci*:-$dff,$dlatch,$memrd_v2
sat -set u_regs.i_measure_valid 0 -prove u_regs.i_measure_lane 0 -verify @measure_logic
sat -set u_regs.i_measure_valid 1 -prove u_pka.hash_r 3'd5 -verify @measure_logic
log cone check: the MEASURE result holds engine lanes of PH_MEASURE alone
