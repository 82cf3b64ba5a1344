rtl/pkg/igp_pkg.sv
rtl/common/igp_flop.sv
rtl/common/igp_sync.sv
rtl/puf/igp_pwr_hs.sv
rtl/puf/igp_puf_sram.sv
rtl/puf/igp_puf_ro_class.sv
rtl/puf/igp_puf_ro.sv
rtl/puf/igp_puf_seq.sv
