# ============================================================================
# macro_fence.tcl : keep macros one halo inside the core
# ============================================================================

# The fence leaves room at the core edges for macro_align.tcl, which moves
# each macro onto the strap pitch after placement.
set block [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

set ::env(RTLMP_FENCE_LX) [expr {double([$core xMin]) / $microns + $halo_x}]
set ::env(RTLMP_FENCE_LY) [expr {double([$core yMin]) / $microns + $halo_y}]
set ::env(RTLMP_FENCE_UX) [expr {double([$core xMax]) / $microns - $halo_x}]
set ::env(RTLMP_FENCE_UY) [expr {double([$core yMax]) / $microns - $halo_y}]

puts "macro fence ($::env(RTLMP_FENCE_LX) $::env(RTLMP_FENCE_LY))\
      ($::env(RTLMP_FENCE_UX) $::env(RTLMP_FENCE_UY)) um"
