# Keep the router off the track behind each macro pin column

# After macro_tracks.tcl a track of the layer above the pins (M5) lies just
# outside each pin column, and its via reaches the pins. The landing of a via
# on the next track inward reaches past the pins into the gap in front of
# the macro's own supply rails (24 nm on most macros), where it breaks the
# spacing, end-of-line or short rules against them. The router still takes
# that track where the pin column is crowded and then cannot mend it. An
# obstruction of one wire width on the inner track, over the height of the
# macro, leaves the router only the outer ways into the pins. Columns whose
# outer track does not reach the pins are left open.

proc mpk_upper_routing_layer { layer } {
  set upper [$layer getUpperLayer]
  while { $upper ne "NULL" && $upper ne "" && [$upper getType] ne "ROUTING" } {
    set upper [$upper getUpperLayer]
  }
  return $upper
}

# Find the widest half landing, along x, of a via from the pin layer upwards
proc mpk_via_landing { tech pin_layer upper } {
  set half 0
  foreach via [$tech getVias] {
    if { [$via getBottomLayer] ne $pin_layer || [$via getTopLayer] ne $upper } {
      continue
    }
    foreach box [$via getBoxes] {
      if { [$box getTechLayer] eq $pin_layer } {
        set half [expr { max($half, max(-[$box xMin], [$box xMax])) }]
      }
    }
  }
  if { $half == 0 } {
    set half [expr { [$upper getWidth] / 2 }]
  }
  return $half
}

proc mpk_block_inner_tracks { } {
  set block [ord::get_db_block]
  set tech [ord::get_db_tech]
  set blocked 0
  set open 0
  foreach inst [$block getInsts] {
    if { ![[$inst getMaster] isBlock] || ![$inst isPlaced] } {
      continue
    }

    # Find the side edge that holds the signal pins
    set ibox [$inst getBBox]
    set left 0
    set right 0
    set pin_layer ""
    set depth 0
    foreach iterm [$inst getITerms] {
      if { [$iterm getSigType] ne "SIGNAL" } {
        continue
      }
      set layer ""
      foreach mpin [[$iterm getMTerm] getMPins] {
        foreach geom [$mpin getGeometry] {
          set layer [$geom getTechLayer]
        }
      }
      if { $layer eq "" || [$layer getDirection] ne "HORIZONTAL" } {
        continue
      }
      set box [$iterm getBBox]
      if { [$box xMin] == [$ibox xMin] } {
        incr left
      } elseif { [$box xMax] == [$ibox xMax] } {
        incr right
      } else {
        continue
      }
      if { $pin_layer eq "" } {
        set pin_layer $layer
        set depth [$box dx]
      } elseif { $pin_layer ne $layer } {
        set pin_layer "mixed"
      }
    }
    if { ($left > 0) == ($right > 0) || $pin_layer eq "" || $pin_layer eq "mixed" } {
      continue
    }
    set upper [mpk_upper_routing_layer $pin_layer]
    if { $upper eq "NULL" || $upper eq "" || [$upper getDirection] ne "VERTICAL" } {
      continue
    }
    set grid [$block findTrackGrid $upper]
    if { $grid eq "NULL" || $grid eq "" || [$grid getNumGridPatternsX] < 1 } {
      continue
    }
    lassign [$grid getGridPatternX 0] origin count pitch
    set landing [mpk_via_landing $tech $pin_layer $upper]

    # Measure from the pin edge to the nearest track outside and inside
    if { $left > 0 } {
      set edge [$ibox xMin]
      set outside [expr { ($edge - $origin) % $pitch }]
    } else {
      set edge [$ibox xMax]
      set outside [expr { ($origin - $edge) % $pitch }]
    }
    set inside [expr { $pitch - $outside }]

    # Block the inner track only where the outer one reaches the pin and
    # the inner via would reach past the pin towards the rails
    if { $outside >= $landing || $inside + $landing <= $depth } {
      incr open
      continue
    }
    if { $left > 0 } {
      set track [expr { $edge + $inside }]
    } else {
      set track [expr { $edge - $inside }]
    }
    set half [expr { [$upper getWidth] / 2 }]
    odb::dbObstruction_create $block $upper [expr { $track - $half }] [$ibox yMin] \
      [expr { $track + $half }] [$ibox yMax]
    incr blocked
  }
  puts "macro_pin_keepout: inner track blocked at $blocked macro pin columns, $open left open"
}

mpk_block_inner_tracks
