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

# The keystream check's flag, which reaches ALERT_CAUSE past its cut, holds no key bit:
# its cone has the generator state and the control, but no key register, key share or
# key bus
select -assert-min 1 w:u_keystream.u_flag.state_r %ci1 t:$dff %i
select -set check_cone w:u_keystream.u_flag.state_r %ci*
select -count @check_cone
select -assert-min 1 @check_cone w:u_keystream.state_r %i
select -assert-none @check_cone @keys %i
log cone check: keystream check flag clear of every key register and the key bus
