# Sign-off figures for the report checker

set signoff_file $::env(REPORTS_DIR)/6_signoff.rpt
set signoff [open $signoff_file w]

# Report the worst path and the failing endpoints per corner and check
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts $signoff "no_paths $corner $check"
      continue
    }
    set worst [lindex $paths 0]
    set start [get_full_name [get_property $worst startpoint]]
    set end [get_full_name [get_property $worst endpoint]]
    puts $signoff [format "worst %s %s %.3f %s %s" $corner $check [get_property $worst slack] $start $end]

    # Count below zero only, because a latch that borrows time ends its path at exactly zero
    set failing 0
    foreach path [find_timing_paths -path_delay $delay -corner $corner -slack_max 0 \
        -group_path_count 1000000 -endpoint_path_count 1] {
      if {[get_property $path slack] < 0} {
        incr failing
      }
    }
    puts $signoff [format "failing %s %s %d" $corner $check $failing]
  }
}

# Count signal nets that join two or more pins and have no wire
set block [ord::get_db_block]
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 10} {
      puts $signoff "unrouted_net [$net getName]"
    }
  }
}
puts $signoff [format "nets %d unrouted %d" $signal_nets $unrouted]

# Count the cells by kind
set macros 0
set cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![$master isFiller] && [$master getType] ne "CORE_WELLTAP"} {
    incr cells
  }
}
puts $signoff [format "instances %d macros %d" $cells $macros]

close $signoff
puts "signoff: wrote $signoff_file"
