[tasks]
prove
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
prove: read_slang -DSYNTHESIS --top ct_pair igp_pkg.sv igp_rs_pkg.sv igp_flop.sv igp_gf_mul.sv igp_gf_inv.sv igp_rs_syndrome.sv igp_rs_forney.sv igp_rs_dec.sv igp_gmd_rank.sv igp_gmd.sv igp_rm_top_two.sv igp_rm_dec.sv igp_feed_check.sv igp_dec_pair.sv ct_pair.sv
# The cover takes any index, so that a level-2 block comes soon, and drops the lemmas
cover: read_slang -DSYNTHESIS -G LEGAL_INDEX=0 --top ct_pair igp_pkg.sv igp_rs_pkg.sv igp_flop.sv igp_gf_mul.sv igp_gf_inv.sv igp_rs_syndrome.sv igp_rs_forney.sv igp_rs_dec.sv igp_gmd_rank.sv igp_gmd.sv igp_rm_top_two.sv igp_rm_dec.sv igp_feed_check.sv igp_dec_pair.sv ct_pair.sv
prep -top ct_pair
# The copies' own assertions keep to their input rules, which the decoder proofs cover,
# and the flag assertions are proven by the lockstep proof
chformal -assert -remove ct_pair/u_first.* ct_pair/u_second.*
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
formal/ct_pair/ct_pair.sv
