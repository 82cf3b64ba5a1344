rtl/pkg/igp_pkg.sv
rtl/keccak/igp_keccak_pkg.sv
rtl/rsdec/igp_rs_pkg.sv
rtl/regs/igp_dispatch_pkg.sv
rtl/pka/igp_pka_pkg.sv
rtl/common/igp_flop.sv
rtl/common/igp_sync.sv
rtl/common/igp_cg_cell.sv
rtl/common/igp_cg.sv
rtl/common/igp_gf_mul.sv
rtl/common/igp_ram_sp.sv
rtl/common/igp_wram.sv
rtl/common/igp_mask_gen.sv
rtl/common/igp_entropy.sv
rtl/regs/igp_cmd_queue.sv
rtl/regs/igp_result_queue.sv
rtl/regs/igp_apb_regs.sv
rtl/regs/igp_window_check.sv
rtl/regs/igp_dispatch_seq.sv
rtl/regs/igp_dispatch_attest.sv
rtl/regs/igp_dispatch.sv
rtl/regs/igp_regs.sv
rtl/alert/igp_alert_pwr.sv
rtl/puf/igp_pwr_hs.sv
rtl/puf/igp_puf_sram.sv
rtl/puf/igp_puf_ro_class.sv
rtl/puf/igp_puf_ro.sv
rtl/puf/igp_puf_seq.sv
rtl/enroll/igp_enroll_majority.sv
rtl/enroll/igp_enroll.sv
rtl/encoder/igp_rm_enc.sv
rtl/encoder/igp_rs_enc.sv
rtl/encoder/igp_binary_enc.sv
rtl/encoder/igp_encoder.sv
rtl/helper/igp_ahb_mgr.sv
rtl/helper/igp_rec_reader.sv
rtl/helper/igp_helper.sv
rtl/rmdec/igp_rm_top_two.sv
rtl/rmdec/igp_rm_dec.sv
rtl/rsdec/igp_gf_inv.sv
rtl/rsdec/igp_rs_syndrome.sv
rtl/rsdec/igp_rs_forney.sv
rtl/rsdec/igp_rs_dec.sv
rtl/gmd/igp_gmd_rank.sv
rtl/gmd/igp_gmd.sv
rtl/pair/igp_feed_check.sv
rtl/pair/igp_dec_pair.sv
rtl/keccak/igp_keccak_linear.sv
rtl/keccak/igp_keccak_chi.sv
rtl/keccak/igp_keccak.sv
rtl/keystream/igp_trivium.sv
rtl/keystream/igp_keystream.sv
rtl/vault/igp_vault_sideload.sv
rtl/vault/igp_vault.sv
rtl/pka/igp_pka_rom.sv
rtl/pka/igp_pka_add.sv
rtl/pka/igp_pka_mul.sv
rtl/pka/igp_pka_alu.sv
rtl/pka/igp_pka_seq.sv
rtl/pka/igp_pka.sv
rtl/top/igp_top.sv
