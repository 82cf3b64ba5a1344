[tasks]
nofault prove
sticky prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
nofault: read_slang -DSYNTHESIS --top pair_lockstep_harness igp_pkg.sv igp_rs_pkg.sv igp_flop.sv igp_gf_mul.sv igp_gf_inv.sv igp_rs_syndrome.sv igp_rs_forney.sv igp_rs_dec.sv igp_gmd_rank.sv igp_gmd.sv igp_rm_top_two.sv igp_rm_dec.sv igp_feed_check.sv igp_dec_pair.sv pair_lockstep_harness.sv
cover: read_slang -DSYNTHESIS -G LEGAL_INDEX=0 --top pair_lockstep_harness igp_pkg.sv igp_rs_pkg.sv igp_flop.sv igp_gf_mul.sv igp_gf_inv.sv igp_rs_syndrome.sv igp_rs_forney.sv igp_rs_dec.sv igp_gmd_rank.sv igp_gmd.sv igp_rm_top_two.sv igp_rm_dec.sv igp_feed_check.sv igp_dec_pair.sv pair_lockstep_harness.sv
sticky: read_slang -DSYNTHESIS -G LEGAL_INDEX=0 --top pair_lockstep_harness igp_pkg.sv igp_rs_pkg.sv igp_flop.sv igp_gf_mul.sv igp_gf_inv.sv igp_rs_syndrome.sv igp_rs_forney.sv igp_rs_dec.sv igp_gmd_rank.sv igp_gmd.sv igp_rm_top_two.sv igp_rm_dec.sv igp_feed_check.sv igp_dec_pair.sv pair_lockstep_harness.sv
prep -top pair_lockstep_harness
# The copies' own assertions keep to their input rules, which the decoder proofs cover
chformal -assert -remove pair_lockstep_harness/u_pair.u_*
# Let the compare see any difference, so the flag sets freely and only its holding is proven
sticky: flatten
sticky: cutpoint pair_lockstep_harness/u_pair.outputs_differ
sticky: chformal -assert -remove pair_lockstep_harness/a_* pair_lockstep_harness/g_point* %u pair_lockstep_harness/a_lockstep_sticky %d
cover: chformal -assert -remove

[files]
rtl/pkg/igp_pkg.sv
rtl/rsdec/igp_rs_pkg.sv
rtl/common/igp_flop.sv
rtl/common/igp_gf_mul.sv
rtl/rsdec/igp_gf_inv.sv
rtl/rsdec/igp_rs_syndrome.sv
rtl/rsdec/igp_rs_forney.sv
rtl/rsdec/igp_rs_dec.sv
rtl/gmd/igp_gmd_rank.sv
rtl/gmd/igp_gmd.sv
rtl/rmdec/igp_rm_top_two.sv
rtl/rmdec/igp_rm_dec.sv
rtl/pair/igp_feed_check.sv
rtl/pair/igp_dec_pair.sv
formal/pair_lockstep/pair_lemmas.svh
formal/pair_lockstep/pair_lockstep_harness.sv
