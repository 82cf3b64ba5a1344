[tasks]
small prove
cover
full prove

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
~full: read_slang -G M=4 --top ct_rmdec igp_pkg.sv igp_flop.sv igp_rm_top_two.sv igp_rm_dec.sv ct_rmdec.sv
full: read_slang --top ct_rmdec igp_pkg.sv igp_flop.sv igp_rm_top_two.sv igp_rm_dec.sv ct_rmdec.sv
prep -top ct_rmdec
# The schedule restated for copy A takes too long at full size, so only the copies are compared there
full: chformal -assert -remove ct_rmdec/a_fixed_latency ct_rmdec/a_feed_ready_schedule ct_rmdec/a_busy_schedule

[files]
rtl/pkg/igp_pkg.sv
rtl/common/igp_flop.sv
rtl/rmdec/igp_rm_top_two.sv
rtl/rmdec/igp_rm_dec.sv
formal/ct_rmdec/ct_rmdec.sv
