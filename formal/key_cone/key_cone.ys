# Key and response cone check

# Read the whole block
read_slang -DSYNTHESIS -f rtl/igp.f --top igp_top
proc

# Registers that hold keys, response bits, shares, codewords, decoder values,
# entropy or the Keccak state. Each must exist, so a renamed register fails.
select -assert-count 1 w:u_vault.root_key_r
select -assert-count 1 w:u_vault.slot_key_r
select -assert-count 1 w:u_keccak.state_r
select -assert-count 1 w:u_keccak.key_r
select -assert-count 1 w:u_keccak.message_r
select -assert-count 1 w:u_keccak.tag_r
select -assert-count 1 w:u_encoder.u_rs_enc.codeword_r
select -assert-count 1 w:u_encoder.lane_mem_r
select -assert-count 1 w:u_encoder.y_r
select -assert-count 1 w:u_encoder.cls_r
select -assert-count 1 w:u_encoder.cand_r
select -assert-count 1 w:u_rm_dec.feed_y_r
select -assert-count 1 w:u_rm_dec.feed_cls_r
select -assert-count 1 w:u_rm_dec.ping_r
select -assert-count 1 w:u_rm_dec.pong_r
select -assert-count 1 w:u_rm_dec.u_top_two.low_r
select -assert-count 1 w:u_rm_dec.u_top_two.high_r
select -assert-count 1 w:u_rm_dec.u_top_two.sym_r
select -assert-count 1 w:u_rm_dec.u_top_two.margin_r
select -assert-count 1 w:u_gmd.rx_r
select -assert-count 1 w:u_gmd.cand_r
select -assert-count 1 w:u_gmd.chosen_r
select -assert-count 1 w:u_gmd.u_rank.margin_r
select -assert-count 1 w:u_gmd.u_dec.lambda_r
select -assert-count 1 w:u_gmd.u_dec.omega_r
select -assert-count 1 w:u_gmd.u_dec.queue_r
select -assert-count 1 w:u_puf_seq.raw_r
select -assert-count 1 w:u_puf_seq.slot_a_r
select -assert-count 1 w:u_puf_seq.slot_b_r
select -assert-count 1 w:u_puf_seq.ones_r
select -assert-count 1 w:u_enroll.buffer_r
select -assert-count 1 w:u_enroll.response_r
select -assert-count 1 w:u_enroll.offset_r
select -assert-count 1 w:u_enroll.class_r
select -assert-count 1 w:u_enroll.carry_r
select -assert-count 1 w:u_enroll.tie_r
select -assert-count 1 w:u_entropy.hold_data_r
select -assert-count 1 w:u_entropy.u_mask_gen.s0_r
select -assert-count 1 w:u_entropy.u_mask_gen.s1_r
select -assert-count 1 w:u_entropy.u_mask_gen.mask_r
select -assert-count 1 w:u_wram.u_ram.rdata_r
select -set secret w:u_vault.root_key_r w:u_vault.slot_key_r w:u_keccak.state_r w:u_keccak.key_r w:u_keccak.message_r w:u_keccak.tag_r w:u_encoder.u_rs_enc.codeword_r w:u_encoder.lane_mem_r w:u_encoder.y_r w:u_encoder.cls_r w:u_encoder.cand_r w:u_rm_dec.feed_y_r w:u_rm_dec.feed_cls_r w:u_rm_dec.ping_r w:u_rm_dec.pong_r w:u_rm_dec.u_top_two.low_r w:u_rm_dec.u_top_two.high_r w:u_rm_dec.u_top_two.sym_r w:u_rm_dec.u_top_two.margin_r w:u_gmd.rx_r w:u_gmd.cand_r w:u_gmd.chosen_r w:u_gmd.u_rank.margin_r w:u_gmd.u_dec.lambda_r w:u_gmd.u_dec.omega_r w:u_gmd.u_dec.queue_r w:u_puf_seq.raw_r w:u_puf_seq.slot_a_r w:u_puf_seq.slot_b_r w:u_puf_seq.ones_r w:u_enroll.buffer_r w:u_enroll.response_r w:u_enroll.offset_r w:u_enroll.class_r w:u_enroll.carry_r w:u_enroll.tie_r w:u_entropy.hold_data_r w:u_entropy.u_mask_gen.s0_r w:u_entropy.u_mask_gen.s1_r w:u_entropy.u_mask_gen.mask_r w:u_wram.u_ram.rdata_r

# Cut the command outcomes that the specification makes readable: tag match,
# GMD failure, PUF status and the health alert
select -assert-count 1 w:u_helper.o_tag_match
select -assert-count 1 w:u_gmd.o_fail
select -assert-count 1 w:u_puf_seq.o_status
select -assert-count 1 w:u_puf_seq.o_recov_health
connect -unset u_helper.o_tag_match
connect -unset u_gmd.o_fail
connect -unset u_puf_seq.o_status
connect -unset u_puf_seq.o_recov_health
opt_clean

# No listed register reaches the APB read data, ready, error or the interrupt
select -set apb_cone w:o_prdata w:o_pready %u w:o_pslverr %u w:o_irq %u %ci*
select -count @apb_cone
select -assert-none @apb_cone @secret %i
log cone check: APB outputs clear of every listed register

# Keys stay off the PUF SRAM write data. The complement of each readout word is
# written back by design, so only the key registers and the key bus are listed.
select -assert-count 1 w:u_keccak.o_key
select -assert-count 1 w:key_bus
select -set keys w:u_vault.root_key_r w:u_vault.slot_key_r w:u_keccak.key_r w:u_keccak.state_r w:u_keccak.o_key w:key_bus
select -set puf_cone w:o_puf_wdata %ci*
select -count @puf_cone
select -assert-none @puf_cone @keys %i
log cone check: PUF SRAM write data clear of every key register and the key bus

# Cut the helper's read-ahead buffer of record rows. The helper proof shows that it
# takes only record rows, and the tag reaches the bus only through those rows.
select -assert-count 1 w:u_helper.u_reader.mem_r
connect -unset u_helper.u_reader.mem_r
opt_clean

# No listed register reaches the AHB write data
select -set ahb_cone w:o_hwdata %ci*
select -count @ahb_cone
select -assert-none @ahb_cone @secret %i
log cone check: AHB write data clear of every listed register
