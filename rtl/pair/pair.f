rtl/pkg/igp_pkg.sv
rtl/common/igp_flop.sv
-f rtl/rmdec/rmdec.f
-f rtl/gmd/gmd.f
rtl/pair/igp_feed_check.sv
rtl/pair/igp_dec_pair.sv
