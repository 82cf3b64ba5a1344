# Key and response cone check, shared steps

# Read the whole block
read_slang -DSYNTHESIS -f rtl/igp.f --top igp_top
proc

# Registers that hold keys or key shares, response bits, shares, codewords, decoder
# values, entropy, the keystream or the Keccak state. Each name must be the output of
# its flip-flops, so a renamed register fails, and so does a name left only as a copy
# of another net, which the cone search would pass over.
select -assert-min 1 w:u_vault.root_key_a_r %ci1 t:$dff %i
select -assert-min 1 w:u_vault.root_key_b_r %ci1 t:$dff %i
select -assert-min 1 w:u_vault.slot_key_a_r %ci1 t:$dff %i
select -assert-min 1 w:u_vault.slot_key_b_r %ci1 t:$dff %i
select -assert-min 1 w:u_vault.lane_a_r %ci1 t:$dff %i
select -assert-min 1 w:u_vault.lane_b_r %ci1 t:$dff %i
select -assert-min 1 w:u_keccak.state_a_r %ci1 t:$dff %i
select -assert-min 1 w:u_keccak.state_b_r %ci1 t:$dff %i
select -assert-min 1 w:u_keccak.cross_a_r %ci1 t:$dff %i
select -assert-min 1 w:u_keccak.cross_b_r %ci1 t:$dff %i
select -assert-min 1 w:u_keccak.key_a_r %ci1 t:$dff %i
select -assert-min 1 w:u_keccak.key_b_r %ci1 t:$dff %i
select -assert-min 1 w:u_keccak.message_a_r %ci1 t:$dff %i
select -assert-min 1 w:u_keccak.message_b_r %ci1 t:$dff %i
select -assert-min 1 w:u_keccak.tag_r %ci1 t:$dff %i
select -assert-min 1 w:u_encoder.u_rs_enc.codeword_r %ci1 t:$dff %i
select -assert-min 1 w:u_encoder.skid_symbol_r %ci1 t:$dff %i
select -assert-min 1 w:u_encoder.lane_a_r %ci1 t:$dff %i
select -assert-min 1 w:u_encoder.lane_b_r %ci1 t:$dff %i
select -assert-min 1 w:u_encoder.u_binary_enc.codeword_r %ci1 t:$dff %i
select -assert-min 1 w:u_encoder.skid_bit_r %ci1 t:$dff %i
select -assert-min 1 w:u_encoder.y_r %ci1 t:$dff %i
select -assert-min 1 w:u_encoder.feed_y_r %ci1 t:$dff %i
select -assert-min 1 w:u_encoder.feed_cls_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_rm_a.feed_y_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_rm_a.feed_cls_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_rm_a.ping_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_rm_a.pong_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_rm_a.u_top_two.low_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_rm_a.u_top_two.high_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_rm_a.u_top_two.sym_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_rm_a.u_top_two.margin_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_rm_b.feed_y_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_rm_b.feed_cls_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_rm_b.ping_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_rm_b.pong_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_rm_b.u_top_two.low_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_rm_b.u_top_two.high_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_rm_b.u_top_two.sym_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_rm_b.u_top_two.margin_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_gmd_a.rx_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_gmd_a.cand_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_gmd_a.chosen_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_gmd_a.u_rank.margin_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_gmd_a.u_dec.lambda_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_gmd_a.u_dec.omega_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_gmd_a.u_dec.queue_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_gmd_b.rx_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_gmd_b.cand_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_gmd_b.chosen_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_gmd_b.u_rank.margin_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_gmd_b.u_dec.lambda_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_gmd_b.u_dec.omega_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_gmd_b.u_dec.queue_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_rm_a.feed_sym_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_rm_a.partial_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_rm_a.acc_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_rm_a.corr_bit_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_rm_a.corr_mag_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_rm_b.feed_sym_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_rm_b.partial_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_rm_b.acc_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_rm_b.corr_bit_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_rm_b.corr_mag_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_gmd_a.chosen_bit_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.u_gmd_b.chosen_bit_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.feed_y_d_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.feed_cls_d_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.rm_out_d_r %ci1 t:$dff %i
select -assert-min 1 w:u_pair.gmd_out_d_r %ci1 t:$dff %i
select -assert-min 1 w:u_puf_seq.raw_r %ci1 t:$dff %i
select -assert-min 1 w:u_puf_seq.slot_a_r %ci1 t:$dff %i
select -assert-min 1 w:u_puf_seq.slot_b_r %ci1 t:$dff %i
select -assert-min 1 w:u_puf_seq.ones_r %ci1 t:$dff %i
select -assert-min 1 w:u_enroll.buffer_r %ci1 t:$dff %i
select -assert-min 1 w:u_enroll.response_r %ci1 t:$dff %i
select -assert-min 1 w:u_enroll.offset_r %ci1 t:$dff %i
select -assert-min 1 w:u_enroll.class_r %ci1 t:$dff %i
select -assert-min 1 w:u_enroll.carry_r %ci1 t:$dff %i
select -assert-min 1 w:u_enroll.stage_a_r %ci1 t:$dff %i
select -assert-min 1 w:u_enroll.stage_b_r %ci1 t:$dff %i
select -assert-min 1 w:u_enroll.tie_r %ci1 t:$dff %i
select -assert-min 1 w:u_enroll.lane_a_r %ci1 t:$dff %i
select -assert-min 1 w:u_enroll.lane_b_r %ci1 t:$dff %i
select -assert-min 1 w:u_entropy.hold_data_r %ci1 t:$dff %i
select -assert-min 1 w:u_keystream.state_r %ci1 t:$dff %i
select -assert-min 1 w:u_entropy.u_mask_gen.s0_r %ci1 t:$dff %i
select -assert-min 1 w:u_entropy.u_mask_gen.s1_r %ci1 t:$dff %i
select -assert-min 1 w:u_entropy.u_mask_gen.mask_r %ci1 t:$dff %i
select -assert-min 1 w:u_wram.u_ram.rdata_r %ci1 t:$dff %i

# Public-key engine registers that hold d, k, the blinded scalar, c_d, c_k, the
# entropy words, the Keccak output lanes, the point coordinates or the output
# register, with the ALU and its multiplier
select -assert-min 1 w:u_pka.word_r %ci1 t:$dff %i
select -assert-min 1 w:u_pka.lane_r %ci1 t:$dff %i
select -assert-min 1 w:u_pka.out_lane_r %ci1 t:$dff %i
select -assert-min 1 w:u_pka.out_r %ci1 t:$dff %i
select -assert-min 1 w:u_pka.u_alu.a_r %ci1 t:$dff %i
select -assert-min 1 w:u_pka.u_alu.b_r %ci1 t:$dff %i
select -assert-min 1 w:u_pka.u_alu.acc_r %ci1 t:$dff %i
select -assert-min 1 w:u_pka.u_alu.top_r %ci1 t:$dff %i
select -assert-min 1 w:u_pka.u_alu.pending_r %ci1 t:$dff %i
select -assert-min 1 w:u_pka.u_alu.carry_r %ci1 t:$dff %i
select -assert-min 1 w:u_pka.u_alu.low_r %ci1 t:$dff %i
select -assert-min 1 w:u_pka.u_alu.factor_r %ci1 t:$dff %i
select -assert-min 1 w:u_pka.u_alu.extra_r %ci1 t:$dff %i
select -assert-min 1 w:u_pka.u_alu.chain_carry_r %ci1 t:$dff %i
select -assert-min 1 w:u_pka.u_alu.reduce_carry_r %ci1 t:$dff %i
select -assert-min 1 w:u_pka.u_alu.addend_r %ci1 t:$dff %i
select -assert-min 1 w:u_pka.u_alu.head_r %ci1 t:$dff %i
select -assert-min 1 w:u_pka.u_alu.mask_r %ci1 t:$dff %i
select -assert-min 1 w:u_pka.u_alu.scalar_r %ci1 t:$dff %i
select -assert-min 1 w:u_pka.u_alu.executed_r %ci1 t:$dff %i
select -assert-min 1 w:u_pka.u_alu.u_mul.x_r %ci1 t:$dff %i
select -assert-min 1 w:u_pka.u_alu.u_mul.y_r %ci1 t:$dff %i
select -assert-min 1 w:u_pka.u_alu.u_mul.part_r %ci1 t:$dff %i
select -assert-min 1 w:u_pka.u_alu.u_mul.low_r %ci1 t:$dff %i
select -assert-min 1 w:u_pka.u_alu.u_mul.low_carry_r %ci1 t:$dff %i
select -assert-min 1 w:u_pka.u_alu.u_mul.high_sum_r %ci1 t:$dff %i
select -assert-min 1 w:u_pka.u_alu.u_mul.high_carry_r %ci1 t:$dff %i
select -assert-min 1 w:u_pka.u_alu.u_mul.product_r %ci1 t:$dff %i
select -set pka_secret w:u_pka.word_r w:u_pka.lane_r w:u_pka.out_lane_r w:u_pka.out_r w:u_pka.u_alu.a_r w:u_pka.u_alu.b_r w:u_pka.u_alu.acc_r w:u_pka.u_alu.top_r w:u_pka.u_alu.pending_r w:u_pka.u_alu.carry_r w:u_pka.u_alu.low_r w:u_pka.u_alu.factor_r w:u_pka.u_alu.extra_r w:u_pka.u_alu.chain_carry_r w:u_pka.u_alu.reduce_carry_r w:u_pka.u_alu.addend_r w:u_pka.u_alu.head_r w:u_pka.u_alu.mask_r w:u_pka.u_alu.scalar_r w:u_pka.u_alu.executed_r w:u_pka.u_alu.u_mul.x_r w:u_pka.u_alu.u_mul.y_r w:u_pka.u_alu.u_mul.part_r w:u_pka.u_alu.u_mul.low_r w:u_pka.u_alu.u_mul.low_carry_r w:u_pka.u_alu.u_mul.high_sum_r w:u_pka.u_alu.u_mul.high_carry_r w:u_pka.u_alu.u_mul.product_r

# The RO read data and the RO front end's counts, differences, sums, compare
# results, tie flags and finished word and classes, with the class registers of
# the sequencer
select -assert-count 1 w:i_ro_rdata
select -assert-min 1 w:u_puf_seq.u_ro.count_r %ci1 t:$dff %i
select -assert-min 1 w:u_puf_seq.u_ro.diff_r %ci1 t:$dff %i
select -assert-min 1 w:u_puf_seq.u_ro.total_r %ci1 t:$dff %i
select -assert-min 1 w:u_puf_seq.u_ro.sum_r %ci1 t:$dff %i
select -assert-min 1 w:u_puf_seq.u_ro.bits_r %ci1 t:$dff %i
select -assert-min 1 w:u_puf_seq.u_ro.ties_r %ci1 t:$dff %i
select -assert-min 1 w:u_puf_seq.u_ro.cls_r %ci1 t:$dff %i
select -assert-min 1 w:u_puf_seq.u_ro.out_word_r %ci1 t:$dff %i
select -assert-min 1 w:u_puf_seq.u_ro.out_cls_r %ci1 t:$dff %i
select -assert-min 1 w:u_puf_seq.raw_cls_r %ci1 t:$dff %i
select -assert-min 1 w:u_puf_seq.slot_cls_r %ci1 t:$dff %i
select -set ro_secret w:i_ro_rdata w:u_puf_seq.u_ro.count_r w:u_puf_seq.u_ro.diff_r w:u_puf_seq.u_ro.total_r w:u_puf_seq.u_ro.sum_r w:u_puf_seq.u_ro.bits_r w:u_puf_seq.u_ro.ties_r w:u_puf_seq.u_ro.cls_r w:u_puf_seq.u_ro.out_word_r w:u_puf_seq.u_ro.out_cls_r w:u_puf_seq.raw_cls_r w:u_puf_seq.slot_cls_r
select -set secret w:u_vault.root_key_a_r w:u_vault.root_key_b_r w:u_vault.slot_key_a_r w:u_vault.slot_key_b_r w:u_vault.lane_a_r w:u_vault.lane_b_r w:u_keccak.state_a_r w:u_keccak.state_b_r w:u_keccak.cross_a_r w:u_keccak.cross_b_r w:u_keccak.key_a_r w:u_keccak.key_b_r w:u_keccak.message_a_r w:u_keccak.message_b_r w:u_keccak.tag_r w:u_encoder.u_rs_enc.codeword_r w:u_encoder.skid_symbol_r w:u_encoder.lane_a_r w:u_encoder.lane_b_r w:u_encoder.u_binary_enc.codeword_r w:u_encoder.skid_bit_r w:u_encoder.y_r w:u_encoder.feed_y_r w:u_encoder.feed_cls_r w:u_pair.u_rm_a.feed_y_r w:u_pair.u_rm_a.feed_cls_r w:u_pair.u_rm_a.ping_r w:u_pair.u_rm_a.pong_r w:u_pair.u_rm_a.u_top_two.low_r w:u_pair.u_rm_a.u_top_two.high_r w:u_pair.u_rm_a.u_top_two.sym_r w:u_pair.u_rm_a.u_top_two.margin_r w:u_pair.u_rm_b.feed_y_r w:u_pair.u_rm_b.feed_cls_r w:u_pair.u_rm_b.ping_r w:u_pair.u_rm_b.pong_r w:u_pair.u_rm_b.u_top_two.low_r w:u_pair.u_rm_b.u_top_two.high_r w:u_pair.u_rm_b.u_top_two.sym_r w:u_pair.u_rm_b.u_top_two.margin_r w:u_pair.u_gmd_a.rx_r w:u_pair.u_gmd_a.cand_r w:u_pair.u_gmd_a.chosen_r w:u_pair.u_gmd_a.u_rank.margin_r w:u_pair.u_gmd_a.u_dec.lambda_r w:u_pair.u_gmd_a.u_dec.omega_r w:u_pair.u_gmd_a.u_dec.queue_r w:u_pair.u_gmd_b.rx_r w:u_pair.u_gmd_b.cand_r w:u_pair.u_gmd_b.chosen_r w:u_pair.u_gmd_b.u_rank.margin_r w:u_pair.u_gmd_b.u_dec.lambda_r w:u_pair.u_gmd_b.u_dec.omega_r w:u_pair.u_gmd_b.u_dec.queue_r w:u_pair.u_rm_a.feed_sym_r w:u_pair.u_rm_a.partial_r w:u_pair.u_rm_a.acc_r w:u_pair.u_rm_a.corr_bit_r w:u_pair.u_rm_a.corr_mag_r w:u_pair.u_rm_b.feed_sym_r w:u_pair.u_rm_b.partial_r w:u_pair.u_rm_b.acc_r w:u_pair.u_rm_b.corr_bit_r w:u_pair.u_rm_b.corr_mag_r w:u_pair.u_gmd_a.chosen_bit_r w:u_pair.u_gmd_b.chosen_bit_r w:u_pair.feed_y_d_r w:u_pair.feed_cls_d_r w:u_pair.rm_out_d_r w:u_pair.gmd_out_d_r w:u_puf_seq.raw_r w:u_puf_seq.slot_a_r w:u_puf_seq.slot_b_r w:u_puf_seq.ones_r w:u_enroll.buffer_r w:u_enroll.response_r w:u_enroll.offset_r w:u_enroll.class_r w:u_enroll.carry_r w:u_enroll.stage_a_r w:u_enroll.stage_b_r w:u_enroll.tie_r w:u_enroll.lane_a_r w:u_enroll.lane_b_r w:u_entropy.hold_data_r w:u_keystream.state_r w:u_entropy.u_mask_gen.s0_r w:u_entropy.u_mask_gen.s1_r w:u_entropy.u_mask_gen.mask_r w:u_wram.u_ram.rdata_r @ro_secret @pka_secret

# Cut the command outcomes that the specification makes readable: tag match,
# GMD failure, lockstep error, keystream check, PUF status and the health alert. The
# lockstep flag compares every output of both decoder copies and is readable by design
# as ALERT_CAUSE.lockstep. The keystream check tells whether the generator is seeded
# and whether all used bits of a step are zero, and is readable by design as
# ALERT_CAUSE.keystream. Its flag is checked to hold no key bit in the APB task. The RO window and class 0 flags are readable only as
# ERR_HEALTH, so the cut of the status and the health alert covers them, as it
# covers the SRAM health tests. They are not cut in the front end, which keeps
# every other path from them in the check.
select -assert-count 1 w:u_helper.o_tag_code
select -assert-count 1 w:u_pair.o_gmd_fail
select -assert-count 1 w:u_pair.o_lockstep_err
select -assert-count 1 w:u_keystream.o_check_err
select -assert-count 1 w:u_puf_seq.o_status
select -assert-count 1 w:u_puf_seq.o_recov_health
select -assert-min 1 w:u_puf_seq.u_ro.window_fail_r %ci1 t:$dff %i
select -assert-min 1 w:u_puf_seq.u_ro.class0_r %ci1 t:$dff %i
select -assert-min 1 w:u_puf_seq.u_ro.class0_fail_r %ci1 t:$dff %i
select -set ro_health w:u_puf_seq.u_ro.window_fail_r w:u_puf_seq.u_ro.class0_r w:u_puf_seq.u_ro.class0_fail_r
connect -unset u_helper.o_tag_code
connect -unset u_pair.o_gmd_fail
connect -unset u_pair.o_lockstep_err
connect -unset u_keystream.o_check_err
connect -unset u_puf_seq.o_status
connect -unset u_puf_seq.o_recov_health
opt_clean

# Cut the engine's outcomes and the two attest results that software reads. The check
# codes and the engine status are readable by design as ERR_FAULT and ERR_RETRY.
# MEASURE results are public, and the register file's MEASURE result register and
# ATTEST_OUT are each turned into a free input and an output of their next value, whose
# cones the attest task checks. Each cut removes the flip-flops that drive the name,
# because connect -unset misses readers that use another name of the same net.
select -assert-count 9 w:u_pka.g_code[*].u_code.state_r %ci1 t:$dff %i
select -assert-count 1 w:u_pka.status_r %ci1 t:$dff %i
select -assert-count 1 w:u_regs.measure_pending_r %ci1 t:$dff %i
select -assert-count 1 w:u_regs.attest_out_r %ci1 t:$dff %i
delete w:u_pka.g_code[*].u_code.state_r %ci1 t:$dff %i
delete w:u_pka.status_r %ci1 t:$dff %i
expose -evert-dff -sep __ w:u_regs.measure_pending_r %ci1 t:$dff %i
expose -evert-dff -sep __ w:u_regs.attest_out_r %ci1 t:$dff %i
opt_clean
select -assert-none w:u_pka.g_code[*].u_code.state_r w:u_pka.status_r %u w:u_regs.measure_pending_r %u w:u_regs.attest_out_r %u %ci1 c:* %i

# Key registers, key shares and the key bus
select -assert-count 1 w:u_keccak.o_key_a
select -assert-count 1 w:u_keccak.o_key_b
select -assert-count 1 w:key_bus_a
select -assert-count 1 w:key_bus_b
select -set keys w:u_vault.root_key_a_r w:u_vault.root_key_b_r w:u_vault.slot_key_a_r w:u_vault.slot_key_b_r w:u_vault.lane_a_r w:u_vault.lane_b_r w:u_keccak.key_a_r w:u_keccak.key_b_r w:u_keccak.state_a_r w:u_keccak.state_b_r w:u_keccak.cross_a_r w:u_keccak.cross_b_r w:u_keccak.o_key_a w:u_keccak.o_key_b w:key_bus_a w:key_bus_b @pka_secret
