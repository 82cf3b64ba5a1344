# Synthesis and netlist timing

# Collect the key=value words. The first lib sets the time unit, so the cells come first.
# With netlist= the script times that netlist and builds nothing.
set settings [dict create top "" flist "" netlist "" sdc "" out "" threads 1 stages "" effort medium \
    lib {} lef {} define {} report_in {} report_path {} keep {} dont_use {} tie_low "" tie_high ""]
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    error "synth.tcl: expected key=value, got '$word'"
  }
  if {![dict exists $settings $key]} {
    error "synth.tcl: unknown key '$key'"
  }
  if {$key in {lib lef define report_in report_path keep dont_use}} {
    dict lappend settings $key $value
  } else {
    dict set settings $key $value
  }
}
foreach key {top sdc out lib} {
  if {[dict get $settings $key] eq ""} {
    error "synth.tcl: no $key given"
  }
}
set top [dict get $settings top]
set out [dict get $settings out]
set netlist [dict get $settings netlist]
if {$netlist eq "" && [dict get $settings flist] eq ""} {
  error "synth.tcl: give flist= or netlist="
}
file mkdir $out

# Read a file list: one source a line, -f for a nested list, +define+NAME for a define,
# // and # start comments. The defines are added to the global list file_defines.
set file_defines {}
set file_lists {}
proc read_file_list {path} {
  global file_defines file_lists
  lappend file_lists $path
  set sources {}
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-[fF]\s+(\S+)$} $line -> nested]} {
      lappend sources {*}[read_file_list $nested]
    } elseif {[regexp {^\+define\+(\S+)$} $line -> names]} {
      lappend file_defines {*}[split $names +]
    } elseif {[string match {[-+]*} $line]} {
      error "synth.tcl: cannot use '$line' in $path"
    } else {
      lappend sources $line
    }
  }
  return $sources
}

# Read the libraries and layout views
puts "synth: $top, libraries [llength [dict get $settings lib]], LEF files [llength [dict get $settings lef]]"
foreach lib [dict get $settings lib] {
  read_liberty $lib
}
foreach lef [dict get $settings lef] {
  read_lef $lef
}
set_thread_count [dict get $settings threads]
if {[llength [dict get $settings dont_use]] > 0} {
  set_dont_use [dict get $settings dont_use]
}

# Keep each register at the polarity the RTL gives it, for the equivalence check
set_design_rules -same_polarity

# Keep the named modules whole and build each once for all its instances, so that no
# logic or register crosses their borders and two copies of one module stay alike.
# Built in place instead, the two decoder copies came out with different flip-flops.
if {$netlist eq "" && [llength [dict get $settings keep]] > 0} {
  puts "synth: keeping [dict get $settings keep] whole, each built once"
  set_keep_hierarchy -ports {*}[dict get $settings keep]
}

# Name the tie cells, each as cell:pin
set tie_options {}
foreach {key option} {tie_low -low tie_high -high} {
  if {[dict get $settings $key] ne ""} {
    lappend tie_options $option [split [dict get $settings $key] :]
  }
}
if {[llength $tie_options] > 0} {
  set_tie_cells {*}$tie_options
}

# Read the sources, or the netlist as it stands
if {$netlist eq ""} {
  set sources [read_file_list [dict get $settings flist]]
  puts "synth: [llength $sources] sources from [dict get $settings flist]"

  # List what synthesis reads, for the digest beside the netlist
  set channel [open $out/sources.txt w]
  foreach path $file_lists {
    puts $channel "list $path"
  }
  foreach path $sources {
    puts $channel "source $path"
  }
  close $channel

  set rtl_options [list -top $top]
  foreach define [concat $file_defines [dict get $settings define]] {
    lappend rtl_options -define $define
  }
  puts "synth: defines [concat $file_defines [dict get $settings define]]"
  read_rtl {*}$rtl_options {*}$sources
} else {
  puts "synth: timing $netlist"
  read_rtl -top $top $netlist
  link_design -as_written
}
read_sdc [dict get $settings sdc]

# Build, and estimate the layout
if {$netlist eq ""} {
  puts "synth: building"
  set build_options [list -effort [dict get $settings effort]]
  if {[dict get $settings stages] ne ""} {
    lappend build_options -stages [dict get $settings stages]
  }
  synthesize {*}$build_options
  report_estimate -path_count 4 > $out/estimate.txt
  report_check_types > $out/limits.txt
}

# Write the reports for the parser
report_results > $out/results.txt
report_cell_usage -flat > $out/cells.txt
report_checks -path_count 5 > $out/paths.txt
if {$netlist eq ""} {
  report_cell_usage > $out/cells_by_module.txt
  write_register_record -flat $out/registers.tsv
}

# Spell a dotted name in every way the tool may write it. After the build the borders
# of kept modules show as / in the names, and in a netlist read back every level is
# joined by a dot.
proc name_spellings {dotted} {
  set levels [split $dotted .]
  set count [expr {[llength $levels] - 1}]
  set spellings {}
  for {set mask 0} {$mask < (1 << $count)} {incr mask} {
    set name [lindex $levels 0]
    for {set level 1} {$level <= $count} {incr level} {
      set separator [expr {($mask >> ($level - 1)) & 1 ? "/" : "."}]
      append name $separator [lindex $levels $level]
    }
    lappend spellings $name
  }
  return $spellings
}

# Find the cells of an instance, or nothing
proc instance_pattern {instance} {
  foreach name [name_spellings $instance] {
    foreach separator {. /} {
      if {[llength [get_cells -quiet $name$separator*]] > 0} {
        return $name$separator
      }
    }
  }
  return ""
}

# Find the registers whose names begin with a dotted name
proc register_pattern {register} {
  foreach name [name_spellings $register] {
    if {[llength [get_cells -quiet $name*]] > 0} {
      return $name
    }
  }
  return $register
}

# Find the end pins of one target: the data pins of the registers whose names begin
# with a dotted name, or, for INSTANCE/PIN, the matching pins of that instance (the
# input pins of a RAM macro)
proc target_pins {target} {
  if {[regexp {^([^/]+)/(.+)$} $target -> instance pin]} {
    foreach name [name_spellings $instance] {
      set pins [get_pins -quiet $name/$pin]
      if {[llength $pins] > 0} {
        return $pins
      }
    }
    return {}
  }
  return [get_pins -quiet [register_pattern $target]*/D]
}

# Append one line to a report
proc section_line {file text} {
  set channel [open $file a]
  puts $channel $text
  close $channel
}

# Report the worst paths into and out of each named instance
set section_file $out/instances.txt
set channel [open $section_file w]
close $channel
foreach instance [dict get $settings report_in] {
  set prefix [instance_pattern $instance]
  foreach direction {to from} {
    section_line $section_file "=== $direction $instance"
    if {$prefix eq ""} {
      section_line $section_file "no figure: no cells in $instance"
      continue
    }
    if {$direction eq "to"} {
      report_checks -to [get_pins $prefix*/D] >> $section_file
    } else {
      report_checks -from [get_cells $prefix*] >> $section_file
    }
  }
}

# Report the worst path from one instance or register into others, each given as
# FROM:TO,TO.. A target with a / names pins. A side without cells or pins leaves the
# figure missing, which the parser fails, and the other reports are still written.
foreach path [dict get $settings report_path] {
  lassign [split $path :] from to
  set from_cells [get_cells -quiet [register_pattern $from]*]
  set to_pins {}
  foreach target [split $to ,] {
    lappend to_pins {*}[target_pins $target]
  }
  section_line $section_file "=== path $path"
  if {[llength $from_cells] == 0} {
    section_line $section_file "no figure: no cells at $from"
  } elseif {[llength $to_pins] == 0} {
    section_line $section_file "no figure: no end pins at $to"
  } else {
    report_checks -from $from_cells -to $to_pins >> $section_file
  }
}

# Write the netlist flat, with the path of each kept module in front of its names
if {$netlist eq ""} {
  write_netlist -flat -paths $out/netlist.v
  puts "synth: wrote $out/netlist.v"
}
