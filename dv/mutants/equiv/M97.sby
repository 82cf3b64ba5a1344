[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS --top m97_miter igp_pkg.sv igp_flop.sv igp_rm_enc.sv igp_rs_enc.sv igp_binary_enc.sv igp_encoder.sv igp_encoder_mutant.sv M97.sv
prep -top m97_miter

[files]
rtl/pkg/igp_pkg.sv
rtl/common/igp_flop.sv
rtl/encoder/igp_rm_enc.sv
rtl/encoder/igp_rs_enc.sv
rtl/encoder/igp_binary_enc.sv
rtl/encoder/igp_encoder.sv
rtl/encoder/igp_encoder_mutant.sv
dv/mutants/equiv/M97.sv
