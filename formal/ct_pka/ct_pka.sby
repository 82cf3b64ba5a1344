[tasks]
prove
alu
cover
cover_run

[options]
prove: mode prove
prove: depth 2
alu: mode prove
alu: depth 2
cover: mode cover
cover: depth 30
cover_run: mode cover
cover_run: depth 120
cover_run: skip 90

[engines]
prove: smtbmc bitwuzla
alu: smtbmc bitwuzla
cover: smtbmc yices
cover_run: smtbmc yices

[script]
# The datapath is left free: each copy's ALU outputs are a cut point of their own
prove: read_slang -DSYNTHESIS --blackboxed-module igp_pka_alu --top ct_pka igp_pkg.sv igp_flop.sv igp_pka_pkg.sv igp_pka_rom.sv igp_pka_add.sv igp_pka_mul.sv igp_pka_alu.sv igp_pka_seq.sv igp_pka.sv ct_pka.sv
alu: read_slang -DSYNTHESIS -G ALU_SCHEDULE=1 --top ct_pka igp_pkg.sv igp_flop.sv igp_pka_pkg.sv igp_pka_rom.sv igp_pka_add.sv igp_pka_mul.sv igp_pka_alu.sv igp_pka_seq.sv igp_pka.sv ct_pka.sv
cover: read_slang -DSYNTHESIS --blackboxed-module igp_pka_alu --top ct_pka igp_pkg.sv igp_flop.sv igp_pka_pkg.sv igp_pka_rom.sv igp_pka_add.sv igp_pka_mul.sv igp_pka_alu.sv igp_pka_seq.sv igp_pka.sv ct_pka.sv
# The program cover runs a short program of its own at two ladder steps
cover_run: read_slang -DSYNTHESIS -G COVER_RUN=1 -G LADDER_COUNT=2 -G EXP_COUNT=2 --blackboxed-module igp_pka_alu --top ct_pka igp_pkg.sv igp_flop.sv igp_pka_pkg.sv ct_pka_rom.sv igp_pka_add.sv igp_pka_mul.sv igp_pka_alu.sv igp_pka_seq.sv igp_pka.sv ct_pka.sv
prove: cutpoint -blackbox
cover: cutpoint -blackbox
cover_run: cutpoint -blackbox
prep -top ct_pka
# Map the program table to logic, whose rows past the program read zero as in synthesis
memory_map

[files]
rtl/pkg/igp_pkg.sv
rtl/common/igp_flop.sv
rtl/pka/igp_pka_pkg.sv
rtl/pka/igp_pka_rom.sv
rtl/pka/igp_pka_add.sv
rtl/pka/igp_pka_mul.sv
rtl/pka/igp_pka_alu.sv
rtl/pka/igp_pka_seq.sv
rtl/pka/igp_pka.sv
formal/ct_pka/ct_pka_rom.sv
formal/ct_pka/ct_pka.sv
