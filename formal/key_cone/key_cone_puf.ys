# Key and response cone check, PUF SRAM write data

script formal/key_cone/setup.ys

# Keys stay off the PUF SRAM write data. The complement of each readout word is
# written back by design, so only the key registers, their shares and the key bus
# are listed.
select -set puf_cone w:o_puf_wdata %ci*
select -count @puf_cone
select -assert-none @puf_cone @keys %i
log cone check: PUF SRAM write data clear of every key register and the key bus

# RO counts stay off the PUF SRAM write data, in the front end and in the
# sequencer's word, share and class registers that carry RO words too
select -set ro_words @ro_secret w:u_puf_seq.raw_r w:u_puf_seq.slot_a_r w:u_puf_seq.slot_b_r w:u_puf_seq.ones_r
select -assert-none @puf_cone @ro_words %i
log cone check: PUF SRAM write data clear of the RO read data and every RO register
