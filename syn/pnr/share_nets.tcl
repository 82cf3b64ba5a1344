# Gated key share nets

# Leave the nets marked in the RTL as synthesis wrote them. Timing repair rebuilds
# cones of logic, and once it replaced the gate of three acknowledge share nets and gave
# their outputs new names, so the share check no longer found them in the routed netlist.
if {![info exists ::env(IGP_SHARE_MARKS)] || ![file exists $::env(IGP_SHARE_MARKS)]} {
  error "share nets: no list of marked nets (make share-marks writes it)"
}
set marks [open $::env(IGP_SHARE_MARKS)]
set lines [split [string trim [read $marks]] "\n"]
close $marks
if {[llength $lines] == 0} {
  error "share nets: the list of marked nets is empty"
}

# Mark every bit of each net, and fail on a count other than its width
foreach line $lines {
  lassign $line name width
  set nets [get_nets -quiet "$name*"]
  if {[llength $nets] != $width} {
    error "share nets: [llength $nets] nets match $name*, where the RTL has $width"
  }
  set_dont_touch $nets
  puts "share nets: $width nets of $name left as they are"
}
