# Macros onto the routing grid, run by the flow after macro placement

# The register-file pins are 24 nm squares on M4 at the macro edge, beside the ends of the
# macro's own M4 supply straps. A pin between two M4 tracks can only be reached with a jog into
# the spacing of those straps, so every macro moves by less than one pitch until its pins sit on
# an M4 track and under an M5 track.
set ikr_block [ord::get_db_block]
set ikr_tech [[ord::get_db] getTech]

proc ikr_nearest_track {block tech layer axis coordinate} {
  set grid [$block findTrackGrid [$tech findLayer $layer]]
  if {$grid eq "NULL"} {
    error "ikr_macro_snap: no $layer tracks"
  }
  lassign [$grid getGridPattern$axis 0] origin count step
  set index [expr {round(double($coordinate - $origin) / $step)}]
  return [expr {$origin + $index * $step}]
}

set ikr_moved 0
foreach inst [$ikr_block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set pin ""
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ni {POWER GROUND}} {
      set pin $iterm
      break
    }
  }
  if {$pin eq ""} {
    continue
  }
  lassign [$pin getAvgXY] found pin_x pin_y
  if {!$found} {
    error "ikr_macro_snap: no pin shape on [$inst getName]"
  }
  set shift_x [expr {[ikr_nearest_track $ikr_block $ikr_tech M5 X $pin_x] - $pin_x}]
  set shift_y [expr {[ikr_nearest_track $ikr_block $ikr_tech M4 Y $pin_y] - $pin_y}]
  if {$shift_x != 0 || $shift_y != 0} {
    lassign [$inst getLocation] x y
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$x + $shift_x}] [expr {$y + $shift_y}]
    $inst setPlacementStatus $status
    incr ikr_moved
  }
}
puts "ikr_macro_snap: $ikr_moved macros moved onto the M4 and M5 tracks"
