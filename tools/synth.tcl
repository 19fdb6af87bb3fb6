# ============================================================================
# synth.tcl : gatesyn run with timing, area and unit reports
# ============================================================================

set start_time [clock seconds]

# ----------------------------------------------------------------------------
# Settings, as key=value words
# ----------------------------------------------------------------------------

array set setting {
  top        {}
  params     {}
  file_list  {}
  sdc        {}
  cell_libs  {}
  macro_libs {}
  dont_use   {}
  resets     {}
  units      {}
  threads    1
  stages     {}
  out        {}
  log        {}
}

foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value] || ![info exists setting($key)]} {
    error "synth.tcl: unknown setting '$word'"
  }
  set setting($key) $value
}

foreach key {top file_list sdc cell_libs out} {
  if {$setting($key) eq ""} {
    error "synth.tcl: setting '$key' is empty"
  }
}

set out $setting(out)
file mkdir $out

# ----------------------------------------------------------------------------
# File list
# ----------------------------------------------------------------------------

proc read_file_list {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  regsub -all -line {//.*$|#.*$} $text {} text
  set words [regexp -all -inline {\S+} $text]
  set files {}
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f"} {
      incr i
      lappend files {*}[read_file_list [lindex $words $i]]
    } else {
      lappend files $word
    }
  }
  return $files
}

# ----------------------------------------------------------------------------
# Libraries and sources
# ----------------------------------------------------------------------------

# The standard cells come first because the first library sets the time unit
# (ps); the macro libraries are in ns.
read_liberty -dont_use $setting(dont_use) {*}$setting(cell_libs)
foreach lib $setting(macro_libs) {
  read_liberty $lib
}

set_thread_count $setting(threads)

set rtl_options [list -top $setting(top)]
foreach param $setting(params) {
  lappend rtl_options -parameter $param
}
read_rtl {*}$rtl_options {*}[read_file_list $setting(file_list)]

# ----------------------------------------------------------------------------
# Build settings
# ----------------------------------------------------------------------------

# Modules stay as cell groups for the per-unit counts, while logic is still
# optimised across their borders.
set_keep_hierarchy -all -across

# Registers hold the value of the source, never its complement, so that the
# equivalence check can pair them.
set_design_rules -same_polarity

if {$setting(resets) ne ""} {
  set_reset_inputs $setting(resets)
}

read_sdc $setting(sdc)

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

# High effort met the clock at full size where the default effort missed it by
# 1 ps, for under twice the run time.
set synth_options {-effort high}
if {$setting(stages) ne ""} {
  lappend synth_options -stages $setting(stages)
}
synthesize {*}$synth_options

write_netlist $out/$setting(top).v
report_results > $out/results.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 20 > $out/paths.txt
report_checks -format end -path_count 1000 -slack_max 0 > $out/failing.txt
report_cell_usage > $out/cells.txt

# ----------------------------------------------------------------------------
# Slack by clock
# ----------------------------------------------------------------------------

proc slack_figures {pins} {
  set worst 1e30
  set total 0.0
  set failing 0
  foreach pin $pins {
    set slack [get_property $pin slack_max]
    if {$slack < $worst} {
      set worst $slack
    }
    if {$slack < 0} {
      set total [expr {$total + $slack}]
      incr failing
    }
  }
  return [list [llength $pins] $worst $total $failing]
}

set slack_rows {}
foreach clock [all_clocks] {
  set name [get_name $clock]
  lappend slack_rows [list "$name registers" {*}[slack_figures [all_registers -clock $name -data_pins]]]
}
lappend slack_rows [list "output ports" {*}[slack_figures [all_outputs]]]

# The whole-path figure of the layout estimate (wires, clock tree, port
# buffers) is only printed as note FLOW-040, so it is read back from the log
# that make collects. The paths of report_estimate are cut at kept modules.
set estimate_note "not found"
if {$setting(log) ne "" && [file exists $setting(log)]} {
  set channel [open $setting(log) r]
  foreach line [split [read $channel] "\n"] {
    if {[regexp {\[FLOW-040\] .*; (the clock .*), by an estimate} $line -> text]} {
      set estimate_note $text
    }
  }
  close $channel
}

# ----------------------------------------------------------------------------
# Cells by unit
# ----------------------------------------------------------------------------

# Each module section of the cell report gives its own cells and the
# instances of kept modules below it; unit figures add these up.
set channel [open $out/cells.txt r]
set module {}
set in_subs 0
foreach line [split [read $channel] "\n"] {
  if {[regexp {^=== (.+) ===$} $line -> name]} {
    set module [expr {$name eq "design hierarchy" ? {} : $name}]
    set in_subs 0
    if {$module ne ""} {
      set local_cells($module) 0
      set local_flops($module) 0
      set local_macros($module) 0
      set subs($module) {}
    }
    continue
  }
  if {$module eq ""} {
    continue
  }
  if {[regexp {^\s+(\d+)\s+\S+\s+cells$} $line -> count]} {
    set local_cells($module) $count
  } elseif {[regexp {^\s+\d+\s+-\s+submodules$} $line]} {
    set in_subs 1
  } elseif {$in_subs && [regexp {^\s+(\d+)\s+-\s+(\S+)$} $line -> count name]} {
    lappend subs($module) $count $name
  } elseif {[regexp {^\s+(\d+)\s+[0-9.]+\s+(\S+)$} $line -> count cell]} {
    if {[regexp {^(DFF|DHL|DLL|ASYNC_DFF|SDF)} $cell]} {
      incr local_flops($module) $count
    } elseif {[regexp {^fake} $cell]} {
      incr local_macros($module) $count
    }
  }
}
close $channel

proc module_total {kind module} {
  upvar #0 local_$kind local subs subs
  set total $local($module)
  foreach {count name} $subs($module) {
    if {[info exists local($name)]} {
      incr total [expr {$count * [module_total $kind $name]}]
    }
  }
  return $total
}

proc instance_count {module top} {
  upvar #0 subs subs
  if {$module eq $top} {
    return 1
  }
  set total 0
  foreach parent [array names subs] {
    foreach {count name} $subs($parent) {
      if {$name eq $module} {
        incr total [expr {$count * [instance_count $parent $top]}]
      }
    }
  }
  return $total
}

set unit_rows {}
foreach unit $setting(units) {
  set instances 0
  set cells 0
  set flops 0
  set macros 0
  foreach module [array names local_cells] {
    if {$module ne $unit && ![string match "${unit}__*" $module] && ![string match "${unit}\$*" $module]} {
      continue
    }
    set count [instance_count $module $setting(top)]
    incr instances $count
    incr cells [expr {$count * [module_total cells $module]}]
    incr flops [expr {$count * [module_total flops $module]}]
    incr macros [expr {$count * [module_total macros $module]}]
  }
  if {$instances > 0} {
    lappend unit_rows [list $unit $instances [expr {$cells / $instances}] $cells \
                         [expr {$flops / $instances}] $flops $macros]
  }
}

set total_cells [module_total cells $setting(top)]
set total_flops [module_total flops $setting(top)]
set total_macros [module_total macros $setting(top)]

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

set channel [open $out/results.txt r]
regexp -line {^area ([0-9.]+)} [read $channel] -> total_area
close $channel

set run_time [expr {[clock seconds] - $start_time}]
set lines {}
lappend lines "Synthesis of $setting(top) ($setting(params))"
lappend lines ""
lappend lines [format "%-28s %s" "run time" "$run_time s on $setting(threads) threads"]
lappend lines [format "%-28s %d" "cells" $total_cells]
lappend lines [format "%-28s %d" "flip-flops" $total_flops]
lappend lines [format "%-28s %d" "macros" $total_macros]
lappend lines [format "%-28s %.1f um2" "area" $total_area]
lappend lines ""
lappend lines [format "%-28s %10s %10s %12s %8s" "setup, ideal clocks" "endpoints" "worst ps" "total ps" "failing"]
foreach row $slack_rows {
  lassign $row label endpoints worst total failing
  if {$endpoints == 0} {
    lappend lines [format "%-28s %10d %10s %12s %8s" $label 0 "-" "-" "-"]
  } else {
    lappend lines [format "%-28s %10d %10.1f %12.1f %8d" $label $endpoints $worst $total $failing]
  }
}
lappend lines [format "%-28s %s" "layout estimate" $estimate_note]
lappend lines ""
lappend lines [format "%-28s %9s %10s %10s %10s %10s %7s" "unit" "instances" "cells/inst" "cells" \
                 "flops/inst" "flops" "macros"]
foreach row $unit_rows {
  lappend lines [format "%-28s %9d %10d %10d %10d %10d %7d" {*}$row]
}

set channel [open $out/summary.txt w]
puts $channel [join $lines "\n"]
close $channel
puts [join $lines "\n"]
