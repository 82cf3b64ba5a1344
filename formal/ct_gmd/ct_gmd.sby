[tasks]
proof
cover

[options]
proof: mode prove
cover: mode cover
cover: depth 115

[engines]
proof: abc pdr
cover: smtbmc yices

[script]
read_slang --no-synthesis-define --top ct_gmd igp_pkg.sv igp_rs_pkg.sv igp_flop.sv igp_gf_mul.sv igp_gf_inv.sv igp_rs_syndrome.sv igp_rs_forney.sv igp_rs_dec.sv igp_gmd_rank.sv igp_gmd.sv ct_gmd.sv
prep -top ct_gmd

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
