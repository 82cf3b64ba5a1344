[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS igp_pkg.sv igp_flop.sv igp_ahb_mgr.sv igp_rec_reader.sv igp_helper.sv helper_hwdata_harness.sv --top helper_hwdata_harness
prep -top helper_hwdata_harness

[files]
rtl/pkg/igp_pkg.sv
rtl/common/igp_flop.sv
rtl/helper/igp_ahb_mgr.sv
rtl/helper/igp_rec_reader.sv
rtl/helper/igp_helper.sv
formal/helper_hwdata/helper_hwdata_harness.sv
