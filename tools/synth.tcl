# Slice synthesis with gatesyn

# Parse the name=value words
set opt [dict create threads 1 dont_use {} reset {} params {} stages {}]
foreach word $argv {
  if {![regexp {^(\w+)=(.*)$} $word -> name value]} {
    error "synth: expected name=value, got '$word'"
  }
  dict set opt $name $value
}
foreach name {top files sdc out libs} {
  if {[dict get $opt $name] eq ""} {
    error "synth: $name= is missing"
  }
}
set top [dict get $opt top]
set out [dict get $opt out]
set reset [dict get $opt reset]
file mkdir $out

proc read_text {path} {
  set channel [open $path]
  set text [read $channel]
  close $channel
  return $text
}

proc write_text {path text} {
  set channel [open $path w]
  puts -nonewline $channel $text
  close $channel
}

# Read the file list, one path a line, following nested -f lists
proc read_file_list {path} {
  set paths {}
  foreach line [split [read_text $path] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [regexp {^(#|//)} $line]} {
      continue
    }
    if {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      lappend paths {*}[read_file_list $nested]
    } else {
      lappend paths $line
    }
  }
  return $paths
}
set sources [read_file_list [dict get $opt files]]

# Keep every unit that the top instantiates, so cells are counted per unit
set top_source [lsearch -inline -glob $sources "*$top.sv"]
if {$top_source eq ""} {
  error "synth: no $top.sv in [dict get $opt files]"
}
set units {}
foreach {match unit} [regexp -all -inline -line -- {^\s*(ehn_\w+)\s+(?:#\(|u_\w+\s*\()} \
    [read_text $top_source]] {
  lappend units $unit
}
set units [lsort -unique $units]
if {[llength $units] == 0} {
  error "synth: no unit instance found in $top_source"
}
puts "synth: units kept apart: $units"

# Read the slow-corner libraries
foreach lib [dict get $opt libs] {
  read_liberty $lib
}
if {[llength [dict get $opt dont_use]] > 0} {
  set_dont_use [dict get $opt dont_use]
}

# Read the design and constraints
set_thread_count [dict get $opt threads]
set_design_rules -same_polarity
set_keep_hierarchy {*}$units
set parameters {}
foreach param [dict get $opt params] {
  lappend parameters -parameter $param
}
read_rtl -top $top {*}$parameters {*}$sources
read_sdc [dict get $opt sdc]

# Synthesize
puts "synth: synthesizing $top with [dict get $opt threads] threads"
if {[dict get $opt stages] ne ""} {
  synthesize -stages [dict get $opt stages]
} else {
  synthesize
}
write_netlist $out/$top.v
puts "synth: wrote $out/$top.v"

# Report reset paths apart. The reset tree is left unbuffered until
# placement, so its paths are reported here but kept out of the slack below.
if {$reset ne ""} {
  report_checks -from [get_ports $reset] -path_count 5 -digits 1 > $out/reset_paths.rpt
  set_false_path -from [get_ports $reset]
}

# Write the reports
puts "synth: writing reports to $out"
report_results > $out/results.rpt
report_cell_usage > $out/cells.rpt
report_design_area > $out/area.rpt
report_checks -path_count 100000 -slack_max 0 -format end -digits 1 > $out/endpoints.rpt
report_estimate -path_count 4 > $out/estimate.rpt

# Pick the five worst failing endpoints of distinct registers
set picked {}
set families {}
foreach line [split [read_text $out/endpoints.rpt] "\n"] {
  if {[regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> end slack start]} {
    set family [regsub -all {\[\d+\]|\$\S*?/} "$start $end" {}]
    if {$family ni $families} {
      lappend families $family
      lappend picked $end
    }
  }
}
set picked [lrange $picked 0 4]
write_text $out/paths.rpt ""
if {[llength $picked] == 0} {
  report_checks -digits 1 > $out/paths.rpt
}
foreach end $picked {
  report_checks -to [list $end] -digits 1 >> $out/paths.rpt
}

# Summarize cells per unit, adding up the variants of a kept module
set cells [dict create]
set area [dict create]
set module ""
foreach line [split [read_text $out/cells.rpt] "\n"] {
  if {[regexp {^=== (.+) ===$} $line -> name]} {
    set module [regsub {(\$\S*|__\w+)$} $name ""]
  } elseif {$module ne "" && [regexp {^\s*(\d+)\s+(\S+)\s+cells$} $line -> count size]} {
    dict lappend cells $module $count
    dict lappend area $module $size
    set module ""
  }
}
if {![dict exists $cells $top] || ![dict exists $cells "design hierarchy"]} {
  error "synth: no cell count for $top or the whole design in $out/cells.rpt"
}
set summary [format "%-16s %10s %12s\n" unit cells "area (um2)"]
foreach module [concat $units [list $top "design hierarchy"]] {
  set label [expr {$module eq "design hierarchy" ? "total" : $module}]
  set count 0
  set size 0.0
  if {[dict exists $cells $module]} {
    set count [expr [join [dict get $cells $module] +]]
    set size [expr [join [dict get $area $module] +]]
  }
  append summary [format "%-16s %10d %12.1f\n" $label $count $size]
}

# Count registers
if {![regexp -line {^registers (\d+)$} [read_text $out/results.rpt] -> registers]} {
  error "synth: no register count in $out/results.rpt"
}
append summary "\n$registers registers\n"

# Summarize the worst paths
set worst [worst_slack -max]
set tns [total_negative_slack -max]
if {$worst > 1e29} {
  error "synth: no timed path"
}
set failing [llength [regexp -all -inline -line {^Endpoint } [read_text $out/endpoints.rpt]]]
append summary [format "\nWorst setup slack %.1f ps, total negative slack %.1f ps, %d failing endpoints\n\n" \
  $worst $tns $failing]
append summary [format "%8s %6s  %-22s %s\n" slack levels units "start -> end"]
set rows {}
foreach line [split [read_text $out/paths.rpt] "\n"] {
  if {[regexp {^Endpoint (\S+), slack (\S+)} $line -> end slack]} {
    lappend rows [list $slack 0 {} "" $end]
  } elseif {[regexp {^Startpoint (\S+),} $line -> start]} {
    lset rows end 3 $start
  } elseif {[regexp {(\S+)/\w+ -> \w+ \(} $line -> cell] && ![string match "*/CLK -> *" $line]} {
    lset rows end 1 [expr {[lindex $rows end 1] + 1}]
    if {[regexp {^(u_\w+)[./]} $cell -> instance] && $instance ni [lindex $rows end 2]} {
      lset rows end 2 [concat [lindex $rows end 2] $instance]
    }
  }
}
if {[llength $rows] != max(1, [llength $picked])} {
  error "synth: $out/paths.rpt holds [llength $rows] paths, expected [llength $picked]"
}
foreach row $rows {
  lassign $row slack levels instances start end
  append summary [format "%8s %6d  %-22s %s -> %s\n" $slack $levels [join $instances ,] $start $end]
}
if {$reset ne ""} {
  if {![regexp -line {^\s*(\S+)\s+slack} [read_text $out/reset_paths.rpt] -> reset_slack]} {
    error "synth: no slack in $out/reset_paths.rpt"
  }
  append summary "\nWorst slack from $reset, kept out above: $reset_slack ps\n"
}
write_text $out/summary.txt $summary
puts -nonewline $summary
