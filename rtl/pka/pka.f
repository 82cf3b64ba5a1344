rtl/pkg/igp_pkg.sv
rtl/common/igp_flop.sv
rtl/pka/igp_pka_pkg.sv
rtl/pka/igp_pka_rom.sv
rtl/pka/igp_pka_add.sv
rtl/pka/igp_pka_mul.sv
rtl/pka/igp_pka_alu.sv
rtl/pka/igp_pka_seq.sv
rtl/pka/igp_pka.sv
