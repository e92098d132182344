# Macro placement of the lane: register files in columns on the west and east
# core edges, pin edges facing the standard cells

# The register files have every signal pin on their west edge in R0, on M4,
# so a column on the west edge is mirrored (MY) and one on the east edge is
# not. A side that runs out of height starts a further column inward, with a
# channel between the pins of the outer column and the back of the inner one.
set column_gap 1.44
set channel 20.0

# Positions snap to the M4 pitch in y, so the M4 pins lie on their tracks. In
# x the pin strip must hold no M3 or M5 track, and the first M5 track outside
# the macro must run 4 nm beyond the pin edge, so the router reaches
# each pin by a via just outside the macro. A track inside the strip drew
# vias onto the pins, where their M4 pads came too close to the macro's
# obstruction and its M4 supply pins, which end 24 nm behind the signal pins.
set grid_y 0.048
set track_reach 4

proc snap_up {value step} {
  return [expr {ceil($value / $step - 1e-6) * $step}]
}

proc snap_down {value step} {
  return [expr {floor($value / $step + 1e-6) * $step}]
}

set block [ord::get_db_block]
set core [$block getCoreArea]
set core_lx [ord::dbu_to_microns [$core xMin]]
set core_ly [ord::dbu_to_microns [$core yMin]]
set core_ux [ord::dbu_to_microns [$core xMax]]
set core_uy [ord::dbu_to_microns [$core yMax]]
set core_height [expr {$core_uy - $core_ly}]

# origin and pitch of the vertical tracks below and above the pins (M3, M5)
proc track_pattern {layer} {
  set tracks [[[ord::get_db_block] findTrackGrid [[ord::get_db_tech] findLayer $layer]] getGridX]
  return [list [lindex $tracks 0] [expr {[lindex $tracks 1] - [lindex $tracks 0]}]]
}
set m3_pattern [track_pattern M3]
set m5_pattern [track_pattern M5]

proc gcd {a b} {
  while {$b != 0} {
    lassign [list $b [expr {$a % $b}]] a b
  }
  return $a
}
set m3_pitch [lindex $m3_pattern 1]
set m5_pitch [lindex $m5_pattern 1]
set track_period [expr {$m3_pitch * $m5_pitch / [gcd $m3_pitch $m5_pitch]}]

# first track of a pattern at or beyond lo, in dbu
proc next_track {pattern lo} {
  lassign $pattern origin pitch
  return [expr {$origin + int(ceil(double($lo - $origin) / $pitch)) * $pitch}]
}

# x span of the signal pins from the macro's west edge in R0, in dbu
proc pin_span {master} {
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        return [list [$box xMin] [$box xMax]]
      }
    }
  }
  error "macro placement: [$master getName] has no signal pin"
}

# x in dbu moved by less than the common pitch of M3 and M5 (0.144 um), west
# or east, to the first place where the pins meet the track rule above
proc pin_x {x master orient direction} {
  lassign [pin_span $master] span_lo span_hi
  set step [expr {$direction eq "east" ? 1 : -1}]
  for {set shift 0} {$shift < $::track_period} {incr shift} {
    set origin [expr {$x + $step * $shift}]
    if {$orient eq "MY"} {
      set lo [expr {$origin + [$master getWidth] - $span_hi}]
      set hi [expr {$origin + [$master getWidth] - $span_lo}]
      set outside [expr {[next_track $::m5_pattern [expr {$hi + 1}]] - $hi}]
    } else {
      set lo [expr {$origin + $span_lo}]
      set hi [expr {$origin + $span_hi}]
      set outside [expr {$lo - [next_track $::m5_pattern [expr {$lo - $::track_reach}]]}]
    }
    if {[next_track $::m3_pattern $lo] > $hi && [next_track $::m5_pattern $lo] > $hi
        && $outside == $::track_reach} {
      return $origin
    }
  }
  error "macro placement: no place for [$master getName] puts its pins clear of the M3 and M5 tracks"
}

# groups of macros by the module that holds their RAM wrappers
set groups [dict create]
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set owner [join [lrange [split [$inst getName] /] 0 end-2] /]
  dict lappend groups $owner $inst
}
if {[dict size $groups] == 0} {
  error "macro placement: the design has no macros"
}

# height of a macro with the gap above it
proc macro_slot {inst gap} {
  return [snap_up [expr {[ord::dbu_to_microns [[$inst getMaster] getHeight]] + $gap}] $::grid_y]
}

proc group_height {insts gap} {
  set height 0.0
  foreach inst $insts {
    set height [expr {$height + [macro_slot $inst $gap]}]
  }
  return $height
}

# tallest group first, each to the side with less height so far
set owners [lsort -command [list apply {{groups gap a b} {
  set height_a [group_height [dict get $groups $a] $gap]
  set height_b [group_height [dict get $groups $b] $gap]
  if {$height_a == $height_b} {
    return [string compare $a $b]
  }
  return [expr {$height_a < $height_b ? 1 : -1}]
}} $groups $column_gap] [dict keys $groups]]

set sides [dict create west {} east {}]
set side_height [dict create west 0.0 east 0.0]
foreach owner $owners {
  set insts [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} \
    [dict get $groups $owner]]
  set side [expr {[dict get $side_height west] <= [dict get $side_height east] ? "west" : "east"}]
  dict set sides $side [concat [dict get $sides $side] $insts]
  dict set side_height $side [expr {[dict get $side_height $side] + [group_height $insts $column_gap]}]
}

# Each side fills columns from the core edge inward. A column is centred in
# the core height.
set reach [dict create west $core_lx east $core_ux]
foreach side {west east} {
  set columns {}
  set column {}
  set height 0.0
  foreach inst [dict get $sides $side] {
    set macro_height [ord::dbu_to_microns [[$inst getMaster] getHeight]]
    if {$column ne {} && $height + $macro_height > $core_height + 1e-6} {
      lappend columns $column
      set column {}
      set height 0.0
    }
    lappend column $inst
    set height [expr {$height + [macro_slot $inst $column_gap]}]
  }
  if {$column ne {}} {
    lappend columns $column
  }

  set edge [expr {$side eq "west" ? $core_lx : $core_ux}]
  foreach column $columns {
    set width 0.0
    foreach inst $column {
      set width [expr {max($width, [ord::dbu_to_microns [[$inst getMaster] getWidth]])}]
    }
    set last [lindex $column end]
    set used [expr {[group_height $column $column_gap] - [macro_slot $last $column_gap] \
      + [ord::dbu_to_microns [[$last getMaster] getHeight]]}]
    set y [snap_down [expr {$core_ly + ($core_height - $used) / 2.0}] $grid_y]
    if {$y < $core_ly} {
      set y [snap_up $core_ly $grid_y]
    }
    if {$side eq "west"} {
      set orient MY
      set x $edge
      set edge [expr {$x + $width + $channel}]
    } else {
      set orient R0
      set x [expr {$edge - $width}]
      set edge [expr {$x - $channel}]
    }
    foreach inst $column {
      set master [$inst getMaster]
      set macro_x [ord::microns_to_dbu $x]
      if {$side eq "west"} {
        set macro_x [pin_x [expr {$macro_x + [ord::microns_to_dbu $width] - [$master getWidth]}] \
          $master $orient east]
      } else {
        set macro_x [pin_x $macro_x $master $orient west]
      }
      set macro_x [ord::dbu_to_microns $macro_x]
      place_macro -macro_name [$inst getName] -location [list $macro_x $y] -orientation $orient -exact
      $inst setPlacementStatus FIRM
      set top [expr {$y + [ord::dbu_to_microns [[$inst getMaster] getHeight]]}]
      set y [expr {$y + [macro_slot $inst $column_gap]}]
    }
    if {$top > $core_uy + 1e-6} {
      error "macro placement: a column on the $side side runs past the core"
    }
    dict set reach $side $edge
  }
}
if {[dict get $reach west] > [dict get $reach east]} {
  error "macro placement: the west and east columns leave no channel between them"
}
