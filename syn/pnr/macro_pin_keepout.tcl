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

source [file join [file dirname [info script]] macro_pins.tcl]

proc mpk_block_inner_tracks { } {
  set block [ord::get_db_block]
  set tech [ord::get_db_tech]
  set blocked 0
  set open 0
  foreach inst [$block getInsts] {
    if { ![[$inst getMaster] isBlock] || ![$inst isPlaced] } {
      continue
    }

    set ibox [$inst getBBox]
    set column [macro_pin_column $block $tech $inst]
    if { $column eq "" } {
      continue
    }
    dict with column {}

    # Measure from the pin edge to the nearest track outside and inside
    if { $side eq "left" } {
      set outside [expr { ($edge - $origin) % $pitch }]
    } else {
      set outside [expr { ($origin - $edge) % $pitch }]
    }
    set inside [expr { $pitch - $outside }]

    # Block the inner track only where the outer one reaches the pin and
    # the inner via would reach past the pin towards the rails
    if { $outside >= $landing || $inside + $landing <= $depth } {
      incr open
      continue
    }
    if { $side eq "left" } {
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
