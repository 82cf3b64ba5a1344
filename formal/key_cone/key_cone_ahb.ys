# Key and response cone check, AHB write data

script formal/key_cone/setup.ys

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
