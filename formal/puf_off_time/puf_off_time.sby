[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
# The handshake runs on a gated clock that may stop, so the proof models both clocks.
# Every solver step is one clock phase, and the depths count steps, two per cycle.
multiclock on
cover: depth 80
prove: depth 40

[engines]
# PDR did not finish within the runner's time limit, and
# k-induction closes at once with the harness lemmas
prove: smtbmc yices
cover: smtbmc yices

[script]
read_verilog -formal puf_off_time_clock.v
read_slang -DSYNTHESIS igp_pkg.sv igp_flop.sv igp_sync.sv igp_cg_cell.sv igp_cg.sv igp_pwr_hs.sv puf_off_time_harness.sv --top puf_off_time_harness
prep -top puf_off_time_harness

[files]
rtl/pkg/igp_pkg.sv
rtl/common/igp_flop.sv
rtl/common/igp_sync.sv
rtl/common/igp_cg_cell.sv
rtl/common/igp_cg.sv
rtl/puf/igp_pwr_hs.sv
formal/puf_off_time/puf_off_time_clock.v
formal/puf_off_time/puf_off_time_harness.sv
