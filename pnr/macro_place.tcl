# The register-file macros are narrow and carry over a hundred pins on one
# long edge, next to the ends of their power rails. With only the halo beside
# that edge the router leaves spacing violations at the rail ends, so the
# macros are placed here in rows, each with its pin edge facing a channel of
# its own and its back the halo away from the next channel.
#
# Each macro is also moved by less than a track. Its pins then lie on the
# tracks of their own layer, and halfway between the tracks of the layer
# above. A via dropped from that layer onto a pin, or onto the macro next to
# it, puts metal of the pin layer against the rail ends, which the router may
# then fail to mend (shorts to a rail end were left at the cube writer's
# pins). The layer above is therefore blocked over a strip along the pin edge,
# so that every wire reaches a pin along its own layer from outside the macro.
# The macro placer that runs next leaves placed macros where they are.
set channel 16.0
set pin_strip 0.2
set halo [lindex $::env(MACRO_PLACE_HALO) 1]

set block [ord::get_db_block]
set core [$block getCoreArea]
set core_left [ord::dbu_to_microns [$core xMin]]
set core_right [ord::dbu_to_microns [$core xMax]]
set core_bottom [ord::dbu_to_microns [$core yMin]]
set core_top [ord::dbu_to_microns [$core yMax]]

# orientation that puts the pins of a master on its left or right edge
proc pin_orientation { master side } {
  set centres 0
  set pins 0
  foreach mterm [$master getMTerms] {
    if { [$mterm getSigType] in {POWER GROUND} } {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set centres [expr { $centres + ([$box xMin] + [$box xMax]) / 2.0 }]
        incr pins
      }
    }
  }
  set pins_left [expr { $centres / $pins < [$master getWidth] / 2.0 }]
  if { $pins_left == ($side eq "left") } {
    return R0
  }
  return MY
}

# offset and pitch of the tracks of a layer, across (x) or along (y) the die
proc track_grid { layer axis } {
  set grid [[ord::get_db_block] findTrackGrid $layer]
  if { $axis eq "x" } {
    set tracks [$grid getGridX]
  } else {
    set tracks [$grid getGridY]
  }
  return [list [lindex $tracks 0] [expr { [lindex $tracks 1] - [lindex $tracks 0] }]]
}

# distance in dbu that takes a coordinate up to the next track
proc to_track { coordinate grid } {
  lassign $grid offset pitch
  return [expr { ($offset - $coordinate) % $pitch }]
}

# centre of the first signal pin of a placed macro, and its layer
proc first_pin { inst } {
  foreach iterm [$inst getITerms] {
    if { [[$iterm getMTerm] getSigType] in {POWER GROUND} } {
      continue
    }
    foreach mpin [[$iterm getMTerm] getMPins] {
      set box [lindex [$mpin getGeometry] 0]
      set layer [$box getTechLayer]
      set inst_box [$iterm getBBox]
      return [list [expr { ([$inst_box xMin] + [$inst_box xMax]) / 2 }] \
        [expr { ([$inst_box yMin] + [$inst_box yMax]) / 2 }] $layer]
    }
  }
  error "macro [$inst getName] has no signal pin"
}

set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -index 0 $macros]

# left to right, then a new row above
set x $core_left
set y $core_bottom
set row_top $core_bottom
foreach entry $macros {
  set inst [lindex $entry 1]
  set master [$inst getMaster]
  set width [ord::dbu_to_microns [$master getWidth]]
  set height [ord::dbu_to_microns [$master getHeight]]
  if { $x + $width + $channel > $core_right } {
    set x $core_left
    set y [expr { $row_top + $halo }]
  }
  if { $x + $width + $channel > $core_right || $y + $height > $core_top } {
    error "macro [$inst getName] does not fit in the core; lower CORE_UTILIZATION"
  }
  set orientation [pin_orientation $master right]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation -exact
  lassign [first_pin $inst] pin_x pin_y layer
  set above [[ord::get_db_tech] findRoutingLayer [expr { [$layer getRoutingLevel] + 1 }]]
  lassign [track_grid $above x] offset pitch
  set shift_x [ord::dbu_to_microns [to_track $pin_x [list [expr { $offset + $pitch / 2 }] $pitch]]]
  set shift_y [ord::dbu_to_microns [to_track $pin_y [track_grid $layer y]]]
  $inst setPlacementStatus PLACED
  place_macro -macro_name [$inst getName] -location [list [expr { $x + $shift_x }] [expr { $y + $shift_y }]] \
    -orientation $orientation -exact
  $inst setPlacementStatus FIRM
  set box [$inst getBBox]
  odb::dbObstruction_create $block $above \
    [expr { [$box xMax] - [ord::microns_to_dbu $pin_strip] }] [$box yMin] [$box xMax] [$box yMax]
  set x [expr { [ord::dbu_to_microns [$box xMax]] + $channel }]
  set row_top [expr { max($row_top, [ord::dbu_to_microns [$box yMax]]) }]
}
