# Register-file macros on the M5 tracks

# The register files have their pins on one edge on M4, as little as 24 nm
# from their own supply stripes. The router left tens of violations at each
# one whose nearest M5 track crossed the pin, and at most one where that track
# passed 2 to 19 nm outside the pin edge. Each one is therefore moved by less
# than half a track pitch, to put an M5 track 9 nm outside its pin edge. The
# offset and pitch are those of the platform's M5 tracks.
set track_offset 0.012
set track_pitch 0.048
set pin_inset 0.009

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set offset [expr {round($track_offset * $dbu)}]
set pitch [expr {round($track_pitch * $dbu)}]
set inset [expr {round($pin_inset * $dbu)}]

# Move each register file
set moved 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock] || ![string match fakeregfile_* [$master getName]]} {
    continue
  }
  set box [$inst getBBox]
  set orient [$inst getOrient]

  # Find the pin edge and where it should lie
  if {$orient in {R0 MX}} {
    set edge [$box xMin]
    set track [expr {$edge - $inset}]
  } elseif {$orient in {MY R180}} {
    set edge [$box xMax]
    set track [expr {$edge + $inset}]
  } else {
    puts "align_macros: [$inst getName] is turned $orient, left where it is"
    continue
  }
  set shift [expr {($track - $offset) % $pitch}]
  if {$shift > $pitch / 2} {
    set shift [expr {$shift - $pitch}]
  }
  if {$shift == 0} {
    continue
  }

  # Move the macro, which the macro placement has locked
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {[$box xMin] - $shift}] [$box yMin]
  $inst setPlacementStatus $status
  incr moved
  puts [format "align_macros: %s moved by %.3f um" [$inst getName] [expr {-double($shift) / $dbu}]]
}
puts "align_macros: $moved register files moved onto the M5 tracks"
