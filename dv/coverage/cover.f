rtl/pkg/igp_pkg.sv
dv/coverage/igp_cover_regs.sv
dv/coverage/igp_cover_dispatch.sv
dv/coverage/igp_cover_alert.sv
dv/coverage/igp_cover_puf.sv
dv/coverage/igp_cover_ro.sv
dv/coverage/igp_cover_ro_seq.sv
dv/coverage/igp_cover_ro_abort.sv
dv/coverage/igp_cover_source.sv
dv/coverage/igp_cover_ahb.sv
dv/coverage/igp_cover_sideload.sv
dv/coverage/igp_cover_gmd.sv
dv/coverage/igp_cover_decode.sv
dv/coverage/igp_cover_pair.sv
dv/coverage/igp_cover_window.sv
dv/coverage/igp_cover_mask.sv
dv/coverage/igp_cover_seed.sv
dv/coverage/igp_cover_keystream.sv
dv/coverage/igp_cover_attest.sv
dv/coverage/igp_cover_pka.sv
dv/coverage/igp_cover_bind.sv
