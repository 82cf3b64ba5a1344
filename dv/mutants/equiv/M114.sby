[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS --top m114_miter igp_pkg.sv igp_flop.sv igp_pka_pkg.sv igp_pka_seq.sv igp_pka_seq_mutant.sv M114.sv
prep -top m114_miter
# Map the phase-length tables to logic, so that induction cannot start them free
memory_map

[files]
rtl/pkg/igp_pkg.sv
rtl/common/igp_flop.sv
rtl/pka/igp_pka_pkg.sv
rtl/pka/igp_pka_seq.sv
rtl/pka/igp_pka_seq_mutant.sv
dv/mutants/equiv/M114.sv
