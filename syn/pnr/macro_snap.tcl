# The memory pins are a column of M4 squares at one edge of each macro. Where
# an M5 track runs through that column the router drops its vias inside the
# macro, against the M4 supply straps, so every macro is shifted by up to half
# a track pitch to put its pin column midway between two M5 tracks.
proc snap_macro_pins {} {
  set block [ord::get_db_block]
  set tracks [[$block findTrackGrid [[ord::get_db_tech] findLayer M5]] getGridX]
  set first [lindex $tracks 0]
  set pitch [expr {[lindex $tracks 1] - $first}]

  foreach instance [$block getInsts] {
    if {![[$instance getMaster] isBlock]} {
      continue
    }
    set center ""
    foreach iterm [$instance getITerms] {
      if {[[$iterm getMTerm] getSigType] ni {POWER GROUND}} {
        set box [$iterm getBBox]
        set center [expr {([$box xMin] + [$box xMax]) / 2}]
        break
      }
    }
    if {$center eq ""} {
      continue
    }
    set shift [expr {$pitch / 2 - ($center - $first) % $pitch}]
    set status [$instance getPlacementStatus]
    lassign [$instance getLocation] x y
    $instance setPlacementStatus PLACED
    $instance setLocation [expr {$x + $shift}] $y
    $instance setPlacementStatus $status
  }
}

snap_macro_pins
