[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 10
prove: depth 4

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS igp_pkg.sv igp_apb_regs.sv apb_prdata_harness.sv --top apb_prdata_harness
prep -top apb_prdata_harness

[files]
rtl/pkg/igp_pkg.sv
rtl/regs/igp_apb_regs.sv
formal/apb_prdata/apb_prdata_harness.sv
