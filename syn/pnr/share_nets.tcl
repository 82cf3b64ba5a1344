# Gated key share nets

# Leave the gated share nets as synthesis wrote them. Timing repair rebuilds cones of
# logic, and once it replaced the gate of three acknowledge share nets and gave their
# outputs new names, so the share check no longer found them in the routed netlist.
foreach pattern {u_vault.u_sideload.ack_share_a* u_vault.u_sideload.ack_share_b* \
    u_keccak.tag_low_a* u_keccak.tag_low_b*} {
  set nets [get_nets -quiet $pattern]
  if {[llength $nets] == 0} {
    error "share nets: no net matches $pattern"
  }
  set_dont_touch $nets
  puts "share nets: [llength $nets] nets of $pattern left as they are"
}
