[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40
prove: depth 4

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS igp_pkg.sv igp_flop.sv igp_ahb_mgr.sv ahb_mgr_harness.sv --top ahb_mgr_harness
prep -top ahb_mgr_harness

[files]
rtl/pkg/igp_pkg.sv
rtl/common/igp_flop.sv
rtl/helper/igp_ahb_mgr.sv
formal/ahb_mgr/ahb_mgr_harness.sv
