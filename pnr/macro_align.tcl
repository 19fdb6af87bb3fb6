# ============================================================================
# macro_align.tcl : align macros with the vertical power straps
# ============================================================================

# Each macro is moved to a multiple of the M5 strap pitch from the core edge,
# so that it sees the straps as a macro at the core edge would. The M4 supply
# pins of the bank macros then end clear of the straps. A pin end that lies
# partly under a strap leaves no room for its via, and the power grid drops it.
set strap_pitch 5.4

set block [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set pitch [expr {round($strap_pitch * $microns)}]

# ----------------------------------------------------------------------------
# Macros and their halos
# ----------------------------------------------------------------------------

proc box_corners {box} {
  list [$box xMin] [$box yMin] [$box xMax] [$box yMax]
}

proc shift_box {corners dx} {
  lassign $corners x0 y0 x1 y1
  list [expr {$x0 + $dx}] $y0 [expr {$x1 + $dx}] $y1
}

proc box_encloses {outer inner} {
  lassign $outer ox0 oy0 ox1 oy1
  lassign $inner ix0 iy0 ix1 iy1
  expr {$ox0 <= $ix0 && $oy0 <= $iy0 && $ox1 >= $ix1 && $oy1 >= $iy1}
}

proc box_area {corners} {
  lassign $corners x0 y0 x1 y1
  expr {wide($x1 - $x0) * ($y1 - $y0)}
}

proc boxes_overlap {a b} {
  lassign $a ax0 ay0 ax1 ay1
  lassign $b bx0 by0 bx1 by1
  expr {$ax0 < $bx1 && $bx0 < $ax1 && $ay0 < $by1 && $by0 < $ay1}
}

set macros [find_macros]
set halos {}
set halo_blockages {}

foreach inst $macros {
  dict set halos $inst [box_corners [$inst getBBox]]
}

# The placer can tie channel blockages to a macro as well as its halo. The
# halo is the smallest blockage of the macro that encloses it, and the others
# are left in place, because taking a channel strip for the halo lets the
# check below pass a move into the neighbour's halo.
foreach blockage [$block getBlockages] {
  set inst [$blockage getInstance]
  if {$inst eq "NULL" || ![dict exists $halos $inst]} {
    continue
  }
  set corners [box_corners [$blockage getBBox]]
  if {![box_encloses $corners [box_corners [$inst getBBox]]]} {
    continue
  }
  if {[dict exists $halo_blockages $inst]
      && [box_area $corners] >= [box_area [dict get $halos $inst]]} {
    continue
  }
  dict set halos $inst $corners
  dict set halo_blockages $inst $blockage
}

foreach inst $macros {
  if {![dict exists $halo_blockages $inst]} {
    puts "macro align: [$inst getName] has no halo blockage"
  }
}

# ----------------------------------------------------------------------------
# Moves
# ----------------------------------------------------------------------------

# The two multiples on either side are tried, nearest first. A move must keep
# the macro in the core and its halo off the halos of the other macros.
set core_box [box_corners $core]
set missed 0

foreach inst $macros {
  lassign [$inst getLocation] x y
  set offset [expr {($x - [$core xMin]) % $pitch}]
  set candidates [lsort -command {apply {{a b} {expr {abs($a) - abs($b)}}}} \
                    [list [expr {-$offset}] [expr {$pitch - $offset}] \
                          [expr {-$offset - $pitch}] [expr {2 * $pitch - $offset}]]]

  set chosen ""
  foreach dx $candidates {
    lassign [shift_box [box_corners [$inst getBBox]] $dx] x0 y0 x1 y1
    if {$x0 < [lindex $core_box 0] || $x1 > [lindex $core_box 2]} {
      continue
    }
    set halo [shift_box [dict get $halos $inst] $dx]
    set clear 1
    foreach other $macros {
      if {$other ne $inst && [boxes_overlap $halo [dict get $halos $other]]} {
        set clear 0
        break
      }
    }
    if {$clear} {
      set chosen $dx
      break
    }
  }

  if {$chosen eq ""} {
    puts "macro align: [$inst getName] has no room on the strap pitch"
    incr missed
    continue
  }

  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $chosen}] $y
  $inst setPlacementStatus $status
  dict set halos $inst [shift_box [dict get $halos $inst] $chosen]

  # The halo blockage is made again at the new place.
  if {[dict exists $halo_blockages $inst]} {
    set blockage [dict get $halo_blockages $inst]
    set soft [$blockage isSoft]
    odb::dbBlockage_destroy $blockage
    set moved [odb::dbBlockage_create $block {*}[dict get $halos $inst] $inst]
    if {$soft} {
      $moved setSoft
    }
  }

  puts [format "macro align: %s moved %.3f um" [$inst getName] [expr {double($chosen) / $microns}]]
}

puts "macro align: [expr {[llength $macros] - $missed}] of [llength $macros] macros on the strap pitch"
