rtl/pkg/igp_pkg.sv
rtl/common/igp_flop.sv
rtl/puf/igp_puf_ro_class.sv
rtl/puf/igp_puf_ro.sv
dv/unit/puf_ro/tb_igp_puf_ro.sv
