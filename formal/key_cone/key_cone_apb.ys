# Key and response cone check, APB outputs

script formal/key_cone/setup.ys

# No listed register reaches the APB read data, ready, error or the interrupt
select -set apb_cone w:o_prdata w:o_pready %u w:o_pslverr %u w:o_irq %u %ci*
select -count @apb_cone
select -assert-none @apb_cone @secret %i
log cone check: APB outputs clear of every listed register

# The RO health flags reach software through the cut status alone
select -assert-none @apb_cone @ro_health %i
log cone check: APB outputs clear of the RO window and class 0 flags
