[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS --top m129_miter igp_pkg.sv igp_flop.sv igp_dispatch_pkg.sv igp_window_check.sv igp_dispatch_seq.sv igp_dispatch_attest.sv igp_dispatch.sv igp_dispatch_mutant.sv M129.sv
prep -top m129_miter

[files]
rtl/pkg/igp_pkg.sv
rtl/common/igp_flop.sv
rtl/regs/igp_dispatch_pkg.sv
rtl/regs/igp_window_check.sv
rtl/regs/igp_dispatch_seq.sv
rtl/regs/igp_dispatch_attest.sv
rtl/regs/igp_dispatch.sv
rtl/regs/igp_dispatch_mutant.sv
dv/mutants/equiv/M129.sv
