[tasks]
prove
prove_four
cover

[options]
prove: mode prove
prove: depth 3
prove_four: mode prove
prove_four: depth 3
cover: mode cover
cover: depth 1040
cover: skip 1025

[engines]
# PDR had not finished after 600 s, and k-induction closes at once with the
# harness lemmas. The cover looks from step 1,025 on, as no read can come earlier.
prove: smtbmc yices
prove_four: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -DSYNTHESIS igp_pkg.sv igp_flop.sv igp_puf_ro_class.sv igp_puf_ro.sv ro_meas_harness.sv --top ro_meas_harness
prove_four: read_slang -DSYNTHESIS -G PAIRS=4 igp_pkg.sv igp_flop.sv igp_puf_ro_class.sv igp_puf_ro.sv ro_meas_harness.sv --top ro_meas_harness
cover: read_slang -DSYNTHESIS -DRO_COVER igp_pkg.sv igp_flop.sv igp_puf_ro_class.sv igp_puf_ro.sv ro_meas_harness.sv --top ro_meas_harness
prep -top ro_meas_harness

[files]
rtl/pkg/igp_pkg.sv
rtl/common/igp_flop.sv
rtl/puf/igp_puf_ro_class.sv
rtl/puf/igp_puf_ro.sv
formal/ro_meas/ro_meas_harness.sv
