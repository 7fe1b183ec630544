# Put each macro's pin column in step with the routing tracks above it

# The RAM macros have their pins as short stubs on a horizontal layer (M4)
# at one side edge, and their own supply rails on the same layer run
# from a small gap (24 nm on most) behind the pins across the macro. A pin
# is reached by a via to the vertical layer above (M5) on one of its
# tracks. The macro placer puts macros anywhere on the manufacturing grid,
# so a track often crosses the pin just behind its outer edge: the via's
# landing on the pin layer then reaches into the macro, 11 to 20 nm from
# the macro's rail, which breaks the end-of-line, corner and metal spacing
# rules against VDD/VSS along the whole pin column, and the router cannot
# mend it as pins, rails and tracks are all fixed.
#
# After the macro placer, shift each macro sideways by less than half a
# track pitch so that a track lies just outside its pin edge, with the via's
# landing overlapping the pin by MACRO_PIN_TRACK_OVERLAP (4 nm). The via
# then keeps off the macro's rails by the pin width less that overlap, and
# the next track inward would hit the rail. The router can still take that
# track in a crowded pin column, so macro_pin_keepout.tcl blocks it.
# Pins in step with the horizontal tracks are left as they are; macros with
# pins on both side edges, or with no pins on a side edge, are not moved.

set mpt_overlap_um 0.004
if { [info exists ::env(MACRO_PIN_TRACK_OVERLAP)] && $::env(MACRO_PIN_TRACK_OVERLAP) ne "" } {
  set mpt_overlap_um $::env(MACRO_PIN_TRACK_OVERLAP)
}

source [file join [file dirname [info script]] macro_pins.tcl]

proc mpt_align_macros { overlap_um } {
  set block [ord::get_db_block]
  set tech [ord::get_db_tech]
  set overlap [ord::microns_to_dbu $overlap_um]
  set core [$block getCoreArea]
  set moved 0
  set kept 0
  foreach inst [$block getInsts] {
    if { ![[$inst getMaster] isBlock] || ![$inst isPlaced] } {
      continue
    }
    set ibox [$inst getBBox]
    set column [macro_pin_column $block $tech $inst]
    if { $column eq "" } {
      incr kept
      continue
    }
    dict with column {}

    # Track just outside the pin edge, its via landing overlapping the pin
    if { $side eq "left" } {
      set offset [expr { $landing - $overlap }]
    } else {
      set offset [expr { $overlap - $landing }]
    }
    set want [expr { ($origin + $offset) % $pitch }]
    set shift [expr { ($want - $edge) % $pitch }]
    if { $shift > $pitch / 2 } {
      set shift [expr { $shift - $pitch }]
    }
    # Stay in the core; the other way round is as good
    if { [$ibox xMin] + $shift < [$core xMin] } {
      set shift [expr { $shift + $pitch }]
    } elseif { [$ibox xMax] + $shift > [$core xMax] } {
      set shift [expr { $shift - $pitch }]
    }
    if { $shift == 0 } {
      incr kept
      continue
    }
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    lassign [$inst getLocation] x y
    $inst setLocation [expr { $x + $shift }] $y
    $inst setPlacementStatus $status
    # The halo of the macro moves with it
    foreach blockage [$block getBlockages] {
      if { [$blockage getInstance] ne $inst } {
        continue
      }
      set bbox [$blockage getBBox]
      set soft [$blockage isSoft]
      set coords [list [expr { [$bbox xMin] + $shift }] [$bbox yMin] [expr { [$bbox xMax] + $shift }] [$bbox yMax]]
      odb::dbBlockage_destroy $blockage
      set new [odb::dbBlockage_create $block {*}$coords $inst]
      if { $soft } {
        $new setSoft
      }
    }
    incr moved
  }
  puts "macro_tracks: $moved macros shifted to put the tracks of their pins' vias in step, $kept left"
}

mpt_align_macros $mpt_overlap_um

# Macros must not overlap after the shifts
set mpt_block [ord::get_db_block]
set mpt_boxes {}
foreach inst [$mpt_block getInsts] {
  if { [[$inst getMaster] isBlock] && [$inst isPlaced] } {
    set b [$inst getBBox]
    foreach other $mpt_boxes {
      lassign $other name x0 y0 x1 y1
      if { [$b xMin] < $x1 && [$b xMax] > $x0 && [$b yMin] < $y1 && [$b yMax] > $y0 } {
        error "macro_tracks: [$inst getName] overlaps $name after the shift"
      }
    }
    lappend mpt_boxes [list [$inst getName] [$b xMin] [$b yMin] [$b xMax] [$b yMax]]
  }
}
