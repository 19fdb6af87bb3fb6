# ============================================================================
# signoff.tcl : per-corner slack and routing figures of a finished unit
# ============================================================================

# The flow runs this file inside a procedure, so the channel is passed on.
set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set out [open $report_file w]

proc put_figure {channel name value} {
  puts $channel [format "%-24s %s" $name $value]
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
# Clock crossing
# ----------------------------------------------------------------------------

# Only a unit with the wrapper clock has a crossing. Every path between the
# domains must end in a bound, never in a check of one clock against the
# other. A Gray pointer's spread is taken over the latest arrivals of its
# bits at the first synchronizer stage, rising and falling, as the largest
# less the smallest, counted from the launching clock pin like the bound. Its
# limit is a clk period, the shortest time between two steps of a pointer.
proc crossing_ends {from to scene min_max} {
  find_timing_paths -from $from -to $to -path_delay $min_max -scenes $scene \
    -group_path_count 100000 -endpoint_path_count 1 -unique_paths_to_endpoint
}

if {[llength [get_clocks -quiet wrck]] > 0} {
  set clk_domain  [get_clocks {clk clk_ports}]
  set wrck_domain [get_clocks {wrck wrck_ports}]
  set directions  [list $clk_domain $wrck_domain $wrck_domain $clk_domain]

  # Pointer synchronizers by their first stage
  set pointers [dict create]
  foreach cell [get_cells *_ptr_sync*meta_q*] {
    set name [get_full_name $cell]
    if {[regexp {^(.*_ptr_sync)\W} $name -> pointer]} {
      dict lappend pointers $pointer $cell
    }
  }

  foreach scene [get_scenes *] {
    set corner [get_name $scene]
    set ends 0
    set unbounded 0
    set worst ""

    foreach {from to} $directions {
      foreach end [crossing_ends $from $to $scene max] {
        incr ends
        if {![$end is_path_delay]} {
          incr unbounded
        }
        set slack [expr {1e12 * [$end slack]}]
        if {$worst eq "" || $slack < $worst} {
          set worst $slack
        }
      }
    }

    set timed 0
    set widest 0.0
    dict for {pointer cells} $pointers {
      set arrivals {}
      foreach {from to} $directions {
        foreach edge {max_rise max_fall} {
          foreach end [crossing_ends $from $cells $scene $edge] {
            if {[$end is_path_delay]} {
              lappend arrivals [expr {1e12 * [$end data_arrival_time]}]
            }
          }
        }
      }

      # A pointer counts as timed once every bit has both arrivals
      if {[llength $cells] >= 2 && [llength $arrivals] == 2 * [llength $cells]} {
        incr timed
        set spread [expr {[tcl::mathfunc::max {*}$arrivals] - [tcl::mathfunc::min {*}$arrivals]}]
        set widest [expr {max($widest, $spread)}]
      }
    }

    put_figure $out "crossing_ends_$corner"      $ends
    put_figure $out "crossing_unbounded_$corner" $unbounded
    if {$worst ne ""} {
      put_figure $out "crossing_worst_$corner"   [format "%.1f" $worst]
    }
    put_figure $out "pointers_$corner"           [dict size $pointers]
    put_figure $out "pointers_timed_$corner"     $timed
    put_figure $out "pointer_skew_$corner"       [format "%.1f" $widest]
  }

  put_figure $out pointer_skew_limit [format "%.1f" [get_property [get_clocks clk] period]]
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
