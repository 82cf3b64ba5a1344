[tasks]
small prove
cover
full prove

[options]
prove: mode prove
cover: mode cover
cover: depth 36

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
~full: read_slang --no-synthesis-define -G M=4 -G POLY=19 -G N=12 -G T=2 -G INDEX_W=4 --top ct_rsdec igp_pkg.sv igp_rs_pkg.sv igp_flop.sv igp_gf_mul.sv igp_gf_inv.sv igp_rs_syndrome.sv igp_rs_forney.sv igp_rs_dec.sv ct_rsdec.sv
full: read_slang --top ct_rsdec igp_pkg.sv igp_rs_pkg.sv igp_flop.sv igp_gf_mul.sv igp_gf_inv.sv igp_rs_syndrome.sv igp_rs_forney.sv igp_rs_dec.sv ct_rsdec.sv
prep -top ct_rsdec

[files]
rtl/pkg/igp_pkg.sv
rtl/rsdec/igp_rs_pkg.sv
rtl/common/igp_flop.sv
rtl/common/igp_gf_mul.sv
rtl/rsdec/igp_gf_inv.sv
rtl/rsdec/igp_rs_syndrome.sv
rtl/rsdec/igp_rs_forney.sv
rtl/rsdec/igp_rs_dec.sv
formal/ct_rsdec/ct_rsdec.sv
