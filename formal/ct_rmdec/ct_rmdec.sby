[tasks]
proof
cover

[options]
proof: mode prove
cover: mode cover
cover: depth 16

[engines]
proof: abc pdr
cover: smtbmc yices

[script]
read_slang --top ct_rmdec igp_pkg.sv igp_flop.sv igp_rm_top_two.sv igp_rm_dec.sv ct_rmdec.sv
prep -top ct_rmdec

[files]
rtl/pkg/igp_pkg.sv
rtl/common/igp_flop.sv
rtl/rmdec/igp_rm_top_two.sv
rtl/rmdec/igp_rm_dec.sv
formal/ct_rmdec/ct_rmdec.sv
