rtl/pkg/igp_pkg.sv
rtl/common/igp_flop.sv
rtl/encoder/igp_rm_enc.sv
rtl/encoder/igp_rs_enc.sv
rtl/encoder/igp_binary_enc.sv
rtl/encoder/igp_encoder.sv
