# Netlist timing at one corner

foreach name {STA_LIBS STA_NETLIST STA_TOP STA_SDC STA_OUT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "sta: $name is not set"
    exit 1
  }
}
set out $::env(STA_OUT)
file mkdir $out

# Read the libraries, netlist and constraints
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# Check that every endpoint is constrained
report_check_types -max_slew -max_capacitance -violators > $out/limits.txt
check_setup -verbose > $out/check_setup.txt

# Report the worst paths of both checks
report_checks -path_delay max -group_path_count 5 -digits 3 > $out/setup_paths.txt
report_checks -path_delay min -group_path_count 5 -digits 3 > $out/hold_paths.txt

# Write the figures for the report parser
set channel [open $out/figures.txt w]
puts $channel "setup_wns [sta::format_time [sta::worst_slack_cmd max] 3]"
puts $channel "setup_tns [sta::format_time [sta::total_negative_slack_cmd max] 3]"
puts $channel "hold_wns [sta::format_time [sta::worst_slack_cmd min] 3]"
puts $channel "hold_tns [sta::format_time [sta::total_negative_slack_cmd min] 3]"
puts $channel "setup_failing_endpoints [sta::endpoint_violation_count max]"
puts $channel "hold_failing_endpoints [sta::endpoint_violation_count min]"
puts $channel "endpoints [sta::endpoint_count]"

# Time the enables of the library's integrated clock gates
proc gate_slack {pins delay} {
  set paths [find_timing_paths -to $pins -path_delay $delay]
  if {[llength $paths] == 0} {
    return none
  }
  return [format %.3f [get_property [lindex $paths 0] slack]]
}
set gate_pins [get_pins -quiet -hierarchical */GATE]
puts $channel "clock_gate_pins [llength $gate_pins]"
if {[llength $gate_pins] > 0} {
  puts $channel "clock_gate_setup [gate_slack $gate_pins max]"
  puts $channel "clock_gate_hold [gate_slack $gate_pins min]"
}

# List each input port that reaches an output port through logic alone
set port_channel [open $out/port_paths.txt w]
foreach port [all_inputs -no_clocks] {
  set paths [find_timing_paths -from $port -to [all_outputs] -path_delay max \
      -group_path_count 100000 -endpoint_path_count 1]
  foreach path $paths {
    puts $port_channel "[get_full_name $port] [get_full_name [get_property $path endpoint]]"
  }
}
close $port_channel

# Take the hold uncertainty out, so races that layout margins do not explain show
set_clock_uncertainty -hold 0 [all_clocks]
puts $channel "hold_wns_no_uncertainty [sta::format_time [sta::worst_slack_cmd min] 3]"
puts $channel "hold_failing_endpoints_no_uncertainty [sta::endpoint_violation_count min]"
if {[llength $gate_pins] > 0} {
  puts $channel "clock_gate_hold_no_uncertainty [gate_slack $gate_pins min]"
}
report_checks -path_delay min -digits 3 > $out/hold_paths_no_uncertainty.txt
close $channel

# List the endpoints that still fail hold. A path that ends at exactly zero passes.
set hold_channel [open $out/hold_endpoints_no_uncertainty.txt w]
foreach path [find_timing_paths -path_delay min -slack_max 0 -group_path_count 1000000 \
    -endpoint_path_count 1] {
  if {[get_property $path slack] < 0} {
    puts $hold_channel [get_full_name [get_property $path endpoint]]
  }
}
close $hold_channel
puts "sta: wrote $out/figures.txt"
