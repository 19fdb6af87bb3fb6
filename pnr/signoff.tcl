# ============================================================================
# signoff.tcl : per-corner slack and routing figures of a finished unit
# ============================================================================

# The flow runs this file inside a procedure, so the channel is passed on.
set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set out [open $report_file w]

proc put_figure {channel name value} {
  puts $channel [format "%-20s %s" $name $value]
}

set block [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------

# Fillers, taps and decaps are left out.
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
set cell_area 0.0

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getName] in $physical_only} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / ($microns * $microns)}]
}

set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($microns * $microns)}]

put_figure $out cells        $cells
put_figure $out macros       $macros
put_figure $out area_um2     [format "%.1f" $cell_area]
put_figure $out core_um2     [format "%.1f" $core_area]
put_figure $out utilisation  [format "%.1f" [expr {100.0 * $cell_area / $core_area}]]

# ----------------------------------------------------------------------------
# Slack by corner
# ----------------------------------------------------------------------------

# Times are in seconds here and written in picoseconds.
foreach scene [get_scenes *] {
  set corner [get_name $scene]
  foreach {check min_max} {setup max hold min} {
    set worst [expr {1e12 * [sta::worst_slack_scene $scene $min_max]}]
    set total [expr {1e12 * [sta::total_negative_slack_scene_cmd $scene $min_max]}]
    put_figure $out "${check}_worst_$corner" [format "%.1f" $worst]
    put_figure $out "${check}_total_$corner" [format "%.1f" $total]
  }
}

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------

set signal_nets 0
set unrouted 0

foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  incr signal_nets
  if {[$net getITermCount] + [$net getBTermCount] > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

put_figure $out signal_nets  $signal_nets
put_figure $out unrouted     $unrouted

close $out
puts "wrote $report_file"
