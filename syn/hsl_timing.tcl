# Timing of the synthesized netlist at one corner, before placement
#
# Environment: TIMING_TOP, TIMING_NETLIST, TIMING_SDC, TIMING_LIBS,
# TIMING_CORNER, TIMING_REPORT. Clocks are ideal and wires are not
# estimated, so these slacks only rank the paths the RTL must fix.

set report $::env(TIMING_REPORT)
set corner $::env(TIMING_CORNER)
set path_limit 400

foreach lib $::env(TIMING_LIBS) {
  read_liberty $lib
}
read_verilog $::env(TIMING_NETLIST)
link_design $::env(TIMING_TOP)
read_sdc $::env(TIMING_SDC)

set out [open $report w]

# Write one section marker
proc section {out name} {
  puts $out "== $name"
}

section $out "corner $corner"

# Summary figures
section $out "setup"
puts $out "worst_slack [sta::format_time [sta::worst_slack_cmd max] 4]"
puts $out "total_negative_slack [sta::format_time [sta::total_negative_slack_cmd max] 4]"
section $out "hold"
puts $out "worst_slack [sta::format_time [sta::worst_slack_cmd min] 4]"
puts $out "total_negative_slack [sta::format_time [sta::total_negative_slack_cmd min] 4]"

# Worst paths, one per endpoint
foreach {kind delay} {setup_paths max hold_paths min} {
  section $out $kind
  set paths [find_timing_paths -path_delay $delay -group_path_count $path_limit \
               -endpoint_path_count 1 -sort_by_slack]
  foreach path $paths {
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    puts $out "path [format %.4f [get_property $path slack]] $start $end"
  }
}

# Worst slack and failing ends of each unit, the top-level instance with its
# generate scope. Register data pins, macro inputs and output ports are ends.
section $out "units"
array set unit_setup {}
array set unit_hold {}
array set unit_setup_fail {}
array set unit_hold_fail {}
array set unit_ends {}
array set block_setup {}
array set block_setup_fail {}
array set block_ends {}
foreach end [concat [all_registers -data_pins] [all_outputs]] {
  set name [get_full_name $end]
  if {![regexp {^((?:g_[^./]*[./])*u_[^./]*)} $name -> unit]} {
    set unit [expr {[string first / $name] < 0 ? "ports" : "top"}]
  }
  set setup [get_property $end slack_max]
  set hold [get_property $end slack_min]
  if {![info exists unit_ends($unit)]} {
    set unit_ends($unit) 0
    set unit_setup($unit) INF
    set unit_hold($unit) INF
    set unit_setup_fail($unit) 0
    set unit_hold_fail($unit) 0
  }
  incr unit_ends($unit)
  if {![regexp {^((?:g_[^./]*[./])*u_[^./]*(?:[./](?:g_[^./]*[./])*u_[^./]*){1,2})} $name -> block]} {
    set block $unit
  }
  if {![info exists block_ends($block)]} {
    set block_ends($block) 0
    set block_setup($block) INF
    set block_setup_fail($block) 0
  }
  incr block_ends($block)
  if {$setup ne "INF"} {
    if {$block_setup($block) eq "INF" || $setup < $block_setup($block)} {
      set block_setup($block) $setup
    }
    if {$setup < 0} {
      incr block_setup_fail($block)
    }
  }
  if {$setup ne "INF"} {
    if {$unit_setup($unit) eq "INF" || $setup < $unit_setup($unit)} {
      set unit_setup($unit) $setup
    }
    if {$setup < 0} {
      incr unit_setup_fail($unit)
    }
  }
  if {$hold ne "INF"} {
    if {$unit_hold($unit) eq "INF" || $hold < $unit_hold($unit)} {
      set unit_hold($unit) $hold
    }
    if {$hold < 0} {
      incr unit_hold_fail($unit)
    }
  }
}
foreach unit [lsort [array names unit_ends]] {
  puts $out "unit $unit $unit_ends($unit) $unit_setup($unit) $unit_setup_fail($unit)\
 $unit_hold($unit) $unit_hold_fail($unit)"
}

# Worst setup slack of the instances up to two levels below the units
section $out "blocks"
foreach block [lsort [array names block_ends]] {
  puts $out "block $block $block_ends($block) $block_setup($block) $block_setup_fail($block)"
}

# Port constraints as the timer holds them
section $out "ports"
foreach port [all_inputs] {
  puts $out "input [get_full_name $port]"
}
foreach port [all_outputs] {
  puts $out "output [get_full_name $port]"
}
close $out

write_sdc -no_timestamp [file rootname $report].sdc
