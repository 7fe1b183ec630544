# Pin columns of the RAM macros

proc macro_upper_routing_layer { layer } {
  set upper [$layer getUpperLayer]
  while { $upper ne "NULL" && $upper ne "" && [$upper getType] ne "ROUTING" } {
    set upper [$upper getUpperLayer]
  }
  return $upper
}

# Half width, along x, of the landing on the pin layer of a via from it
# to the layer above, the widest of the technology's vias between them
proc macro_via_landing { tech pin_layer upper } {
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

# The column of signal pins of a placed macro on one side edge, on one
# horizontal layer, reached from a vertical layer above with a track grid.
# Returns a dict (side, edge, depth, upper, origin, pitch, landing), or an
# empty string for a macro with pins on both side edges, none, or on more
# than one layer.
proc macro_pin_column { block tech inst } {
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
    return ""
  }
  set upper [macro_upper_routing_layer $pin_layer]
  if { $upper eq "NULL" || $upper eq "" || [$upper getDirection] ne "VERTICAL" } {
    return ""
  }
  set grid [$block findTrackGrid $upper]
  if { $grid eq "NULL" || $grid eq "" || [$grid getNumGridPatternsX] < 1 } {
    return ""
  }
  lassign [$grid getGridPatternX 0] origin count pitch
  if { $left > 0 } {
    set side left
    set edge [$ibox xMin]
  } else {
    set side right
    set edge [$ibox xMax]
  }
  return [dict create side $side edge $edge depth $depth upper $upper origin $origin \
    pitch $pitch landing [macro_via_landing $tech $pin_layer $upper]]
}
