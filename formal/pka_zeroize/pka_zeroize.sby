[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS igp_pkg.sv igp_flop.sv igp_alert_pwr.sv igp_pka_pkg.sv igp_pka_rom.sv igp_pka_add.sv igp_pka_mul.sv igp_pka_alu.sv igp_pka_seq.sv igp_pka.sv pka_zeroize_harness.sv --top pka_zeroize_harness
prep -top pka_zeroize_harness
# Map the program table to logic, whose rows past the program read zero as in synthesis
memory_map

[files]
rtl/pkg/igp_pkg.sv
rtl/common/igp_flop.sv
rtl/alert/igp_alert_pwr.sv
rtl/pka/igp_pka_pkg.sv
rtl/pka/igp_pka_rom.sv
rtl/pka/igp_pka_add.sv
rtl/pka/igp_pka_mul.sv
rtl/pka/igp_pka_alu.sv
rtl/pka/igp_pka_seq.sv
rtl/pka/igp_pka.sv
formal/pka_zeroize/pka_zeroize_harness.sv
