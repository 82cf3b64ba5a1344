rtl/pkg/igp_pkg.sv
rtl/common/igp_flop.sv
rtl/keccak/igp_keccak_pkg.sv
rtl/keccak/igp_keccak_linear.sv
rtl/keccak/igp_keccak_chi.sv
rtl/keccak/igp_keccak.sv
