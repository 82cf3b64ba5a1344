rtl/pkg/igp_pkg.sv
rtl/common/igp_flop.sv
rtl/keystream/igp_trivium.sv
rtl/keystream/igp_keystream.sv
