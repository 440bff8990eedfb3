# Unit layout summary

set summary_file $::env(REPORTS_DIR)/unit_summary.rpt
set ::unit_summary [open $summary_file w]

# Write one figure to the log and the summary
proc figure {name args} {
  puts $::unit_summary "$name [join $args { }]"
  puts "summary: $name [join $args { }]"
}

# Format a slack given in seconds as nanoseconds
proc ns {seconds} {
  if {$seconds > 1e20} {
    return "none"
  }
  return [format %.3f [expr {$seconds * 1e9}]]
}

set block [ord::get_db_block]
figure unit $::env(DESIGN_NAME)

# Count cells, flops and macros
set physical_masters [find_physical_only_masters]
set cell_count 0
set macro_count 0
set placed_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_masters [$master getName]] >= 0} {
    continue
  }
  incr cell_count
  if {[$master isBlock]} {
    incr macro_count
  }
  set placed_area [expr {$placed_area + double([$master getWidth]) * [$master getHeight]}]
}
set flop_count 0
foreach cell [all_registers -cells -edge_triggered] {
  if {![[[$block findInst [get_full_name $cell]] getMaster] isBlock]} {
    incr flop_count
  }
}
figure cells $cell_count
figure flops $flop_count
figure macros $macro_count

# Die area and utilisation of the core
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set core [$block getCoreArea]
set die_width [expr {double([$die dx]) / $dbu}]
set die_height [expr {double([$die dy]) / $dbu}]
set core_area [expr {double([$core dx]) * [$core dy]}]
figure die_um [format %.1f $die_width] [format %.1f $die_height]
figure die_area_mm2 [format %.4f [expr {$die_width * $die_height / 1e6}]]
figure utilisation_pct [format %.1f [expr {100.0 * $placed_area / $core_area}]]

# Setup and hold at each corner, recovery and removal included
set missed 0
foreach corner [sta::corners] {
  set name [$corner name]
  foreach {check delay} {setup max hold min} {
    set worst [sta::worst_slack_scene $corner $delay]
    set total [sta::total_negative_slack_scene_cmd $corner $delay]
    figure ${check}_$name [ns $worst] [ns $total]
    if {$worst < 0} {
      set missed 1
    }
    set path [lindex [find_timing_paths -corner $name -path_delay $delay -sort_by_slack] 0]
    if {$path ne ""} {
      figure ${check}_path_$name [format %.3f [get_property $path slack]] \
        [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]
    }
  }
}

# The reset tree must be timed by now
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  foreach {check delay} {recovery max removal min} {
    set paths [find_timing_paths -to $async_pins -path_delay $delay -group_path_count 1]
    if {[llength $paths] == 0} {
      error "report: $check is not timed on [llength $async_pins] asynchronous pins"
    }
    figure $check [format %.3f [get_property [lindex $paths 0] slack]]
  }
}

# Count the router's DRC violations
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_file]} {
  error "report: no DRC report $drc_file"
}
set drc_count 0
set drc_in [open $drc_file r]
while {[gets $drc_in line] >= 0} {
  if {[regexp {^violation type:} $line]} {
    incr drc_count
  } elseif {![regexp {^\s*$|^\s+(srcs|bbox|congestion)} $line]} {
    error "report: unparsed DRC line: $line"
  }
}
close $drc_in
figure drc $drc_count

# Antenna violations and nets left open
set antenna_count [check_antennas -report_file $::env(REPORTS_DIR)/unit_antennas.log]
figure antenna $antenna_count
set open_count 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr open_count
  }
}
figure unrouted_nets $open_count

if {$missed || $drc_count > 0 || $antenna_count > 0 || $open_count > 0} {
  figure result missed
} else {
  figure result met
}
close $::unit_summary
