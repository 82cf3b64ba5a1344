[tasks]
small prove
cover
full prove

[options]
prove: mode prove
cover: mode cover
cover: depth 100

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
small: read_slang --no-synthesis-define -G M=4 -G POLY=19 -G N=12 -G T=2 -G TRIALS=3 -G ERASE_STEP=2 -G MARGIN_BITS=7 -G INDEX_W=4 --top ct_gmd igp_pkg.sv igp_rs_pkg.sv igp_flop.sv igp_gf_mul.sv igp_gf_inv.sv igp_rs_syndrome.sv igp_rs_forney.sv igp_rs_dec.sv igp_gmd_rank.sv igp_gmd.sv ct_gmd.sv
# A whole decode of both levels fits the search depth only at a smaller code
cover: read_slang --no-synthesis-define -G M=4 -G POLY=19 -G N=6 -G T=1 -G TRIALS=2 -G ERASE_STEP=1 -G MARGIN_BITS=7 -G INDEX_W=3 --top ct_gmd igp_pkg.sv igp_rs_pkg.sv igp_flop.sv igp_gf_mul.sv igp_gf_inv.sv igp_rs_syndrome.sv igp_rs_forney.sv igp_rs_dec.sv igp_gmd_rank.sv igp_gmd.sv ct_gmd.sv
full: read_slang --top ct_gmd igp_pkg.sv igp_rs_pkg.sv igp_flop.sv igp_gf_mul.sv igp_gf_inv.sv igp_rs_syndrome.sv igp_rs_forney.sv igp_rs_dec.sv igp_gmd_rank.sv igp_gmd.sv ct_gmd.sv
prep -top ct_gmd
# The RS decoder proof covers the decoder's schedule, and the sequencer's own assertions keep to its input rules
small: chformal -assert -remove ct_gmd/*.u_dec.a_*_schedule
# The rank's sorting assertions take too long at full size and are proven at the small size
full: chformal -assert -remove ct_gmd/*.a_sorted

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
formal/ct_gmd/ct_gmd.sv
