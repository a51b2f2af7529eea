# The memory macros stand in columns of back-to-back pairs, so that every pin
# edge faces a channel of standard cells. The register files carry some 200
# pins on one M4 edge, and with the macros packed together by the placer the
# router could not bring those pins out clean.
set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

proc to_dbu {microns} {
  return [expr {round($microns * [[ord::get_db_block] getDbUnitsPerMicron])}]
}

# Pin edges sit halfway between two M5 stripes of the platform's grid (pitch
# 5.4 um, offset 0.3 um from the core), so that the via stacks of the stripes
# stay clear of the pins.
set stripe_pitch [to_dbu 5.4]
set stripe_mid   [to_dbu [expr {0.3 + 2.7}]]
set channel      [to_dbu $::env(PNR_MACRO_CHANNEL)]
set margin       [to_dbu 10]

# The two macros of a pair stand 0.1 um apart or a little more. Nearer, the
# obstructions of their lower layers break the corner and spacing rules.
set pair_gap     [to_dbu 0.1]

# Stacked macros stand 0.2 um apart, because the wide M4 supply rails at their
# top and bottom edges need 0.072 um between them.
set stack_gap    [to_dbu 0.2]

# Pins sit on M4 tracks and halfway between two M5 tracks. A pin centred on
# an M5 track drew the router into a via inside the pin, whose M4 enclosure
# reaches past the pin to within 0.013 um of the macro's supply rails.
set m5 [$block findTrackGrid [$tech findLayer M5]]
lassign [$m5 getGridPatternX 0] m5_origin m5_count m5_step
set m5_between [expr {$m5_origin + $m5_step / 2}]
set m4 [$block findTrackGrid [$tech findLayer M4]]
lassign [$m4 getGridPatternY 0] m4_origin m4_count m4_step

proc snap_up {value origin step} {
  set rest [expr {($value - $origin) % $step}]
  return [expr {$rest == 0 ? $value : $value + $step - $rest}]
}

proc first_pin {master} {
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        return [list [expr {([$box xMin] + [$box xMax]) / 2}] [expr {([$box yMin] + [$box yMax]) / 2}]]
      }
    }
  }
  error "macro [$master getName] has no signal pin"
}

# PAIRS
set macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} [find_macros]]
if {[llength $macros] == 0} {
  return
}
set pairs {}
set plan {}
for {set i 0} {$i < [llength $macros]} {incr i 2} {
  lappend pairs [lrange $macros $i [expr {$i + 1}]]
}

# COLUMNS
# The left macro keeps its pins on the left (R0), the right one is mirrored
# (MY) to bring its pins to the right.
set x_pins [snap_up [expr {[$core xMin] + $channel}] [expr {[$core xMin] + $stripe_mid}] $stripe_pitch]
set y [expr {[$core yMin] + $margin}]
set column_width 0
foreach pair $pairs {
  set height 0
  foreach inst $pair {
    set height [expr {max($height, [[$inst getMaster] getHeight])}]
  }
  if {$y + $height > [$core yMax] - $margin} {
    set right_edge [expr {$x_pins + $column_width + $channel}]
    set x_pins [snap_up $right_edge [expr {[$core xMin] + $stripe_mid}] $stripe_pitch]
    set y [expr {[$core yMin] + $margin}]
    set column_width 0
  }
  set y_snapped $y
  set x $x_pins
  set side 0
  foreach inst $pair {
    set master [$inst getMaster]
    lassign [first_pin $master] pin_x pin_y
    set y_snapped [expr {max($y_snapped, [snap_up [expr {$y + $pin_y}] $m4_origin $m4_step] - $pin_y)}]
    if {$side == 0} {
      set x [expr {[snap_up [expr {$x + $pin_x}] $m5_between $m5_step] - $pin_x}]
      set orient R0
    } else {
      set pin_right [expr {[$master getWidth] - $pin_x}]
      set x [expr {[snap_up [expr {$x + $pin_right}] $m5_between $m5_step] - $pin_right}]
      set orient MY
    }
    dict set placed $inst [list $x $orient]
    set x [expr {$x + [$master getWidth] + $pair_gap}]
    incr side
  }
  set column_width [expr {max($column_width, $x - $x_pins)}]
  foreach inst $pair {
    lassign [dict get $placed $inst] left orient
    lappend plan [list $inst $left $y_snapped $orient]
  }
  set y [expr {$y_snapped + $height + $stack_gap}]
}

# PLACEMENT
# A core too narrow for the columns and their channels (a small unit with
# few macros) is left to the macro placer.
if {$x_pins + $column_width + $channel > [$core xMax]} {
  puts "macro_place.tcl: the macro columns need more width than the core has, so the macro placer places the macros"
  return
}
foreach entry $plan {
  lassign $entry inst left bottom orient
  place_macro -macro_name [$inst getName] -location [list [expr {double($left) / $dbu}] [expr {double($bottom) / $dbu}]] \
    -orientation $orient -exact
  $inst setPlacementStatus FIRM
}
