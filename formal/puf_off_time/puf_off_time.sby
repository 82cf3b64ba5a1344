[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30
prove: depth 20

[engines]
# PDR did not finish within the runner's time limit, and
# k-induction closes at once with the harness lemmas
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS igp_pkg.sv igp_flop.sv igp_sync.sv igp_pwr_hs.sv puf_off_time_harness.sv --top puf_off_time_harness
prep -top puf_off_time_harness

[files]
rtl/pkg/igp_pkg.sv
rtl/common/igp_flop.sv
rtl/common/igp_sync.sv
rtl/puf/igp_pwr_hs.sv
formal/puf_off_time/puf_off_time_harness.sv
