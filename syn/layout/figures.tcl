# Layout figures of the routed slice

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# Use the extracted parasitics where the flow wrote them
set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
  puts "figure parasitics extracted"
} else {
  estimate_parasitics -placement
  puts "figure parasitics estimated"
}

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Print die and core size
foreach {name box} [list die [$block getDieArea] core [$block getCoreArea]] {
  set width [expr {double([$box dx]) / $dbu}]
  set height [expr {double([$box dy]) / $dbu}]
  puts [format "figure %s_um %.2f %.2f" $name $width $height]
}

# Count cells and their area, leaving out fill, tap and end cells
set std_cells 0
set macros 0
set std_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {![$master isFiller] && [$master getType] ni {CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    incr std_cells
    set std_area [expr {$std_area + $area}]
  }
}
puts "figure std_cells $std_cells"
puts "figure macros $macros"
puts [format "figure std_area_um2 %.1f" $std_area]
puts [format "figure macro_area_um2 %.1f" $macro_area]

# Count signal nets with two or more pins and no wire
set unrouted 0
set routed 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts "figure routed_nets $routed"
puts "figure unrouted_nets $unrouted"

# Report worst slack at each corner
foreach corner $::env(CORNERS) {
  foreach {check type} {setup -max hold -min} {
    puts [format "figure %s_%s_ps %.1f" $check $corner [worst_slack $type -corner $corner]]
  }
}

# Show the worst paths, for a layout that fails
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 5 -format end -digits 1
  report_checks -path_delay min -corner $corner -group_path_count 5 -format end -digits 1
}
