# Table macro placement

# Each lane of the table owns one band of the die. Copy 0 of the lane sits in
# the left column and copy 1 in the right one, and the lane logic between them
# in the middle corridor. In a column, bank 0 is mirrored so that its pins face
# up and bank 1 faces down, and both open onto one channel of standard cells.
# The 8-bit check macro sits beside its 64-bit data macro on the corridor side,
# with its pin edge in line with the data macro.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x0 [expr {double([$core xMin]) / $dbu}]
set core_y0 [expr {double([$core yMin]) / $dbu}]
set core_x1 [expr {double([$core xMax]) / $dbu}]
set core_y1 [expr {double([$core yMax]) / $dbu}]

set num_lanes 8
set num_copies 2
set num_banks 2

# Space beside the columns for pins and vertical wires
set side_gap 120.0
# Space between a data macro and its check macro, which also lets vertical
# wires through the band
set pair_gap 40.32
# Channel of standard cells between the two banks of one lane copy
set channel 83.16
# Space between the backs of neighbouring lane bands
set band_gap 7.56

# Index the macros by their instance names without escapes
set table_macro_insts [dict create]
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    dict set table_macro_insts [string map {\\ {}} [$inst getName]] $inst
  }
}

# Return the macro of one RAM tile
proc table_macro {lane copy bank tile} {
  set prefix "g_lane\[$lane\].u_lane.g_copy\[$copy\].g_bank\[$bank\].u_ram.u_macro.g_macro\[$tile\].u_tile."
  dict for {name inst} $::table_macro_insts {
    if {[string first $prefix $name] == 0} {
      return $inst
    }
  }
  error "table macros: no macro for lane $lane copy $copy bank $bank tile $tile"
}

# Snap a coordinate onto the site grid of the core
proc snap {value origin step} {
  return [expr {$origin + round(($value - $origin) / $step) * $step}]
}

set site_width 0.48
set row_height 3.78

set data_inst [table_macro 0 0 0 0]
set check_inst [table_macro 0 0 0 1]
set data_width [expr {double([[$data_inst getMaster] getWidth]) / $dbu}]
set data_height [expr {double([[$data_inst getMaster] getHeight]) / $dbu}]
set check_width [expr {double([[$check_inst getMaster] getWidth]) / $dbu}]
set check_height [expr {double([[$check_inst getMaster] getHeight]) / $dbu}]

set strip_width [expr {$data_width + $pair_gap + $check_width}]
set band_height [expr {2 * $data_height + $channel}]
set stack_height [expr {$num_lanes * $band_height + ($num_lanes - 1) * $band_gap}]
set bottom_gap [expr {($core_y1 - $core_y0 - $stack_height) / 2}]
set corridor [expr {$core_x1 - $core_x0 - 2 * ($side_gap + $strip_width)}]
if {$corridor < 100 || $bottom_gap < 10} {
  error "table macros: core too small, corridor $corridor um, bottom gap $bottom_gap um"
}
puts "table macros: strip $strip_width um, band $band_height um, corridor $corridor um"

# Left edges of the data and check macros in each column
set left_data_x [expr {$core_x0 + $side_gap}]
set left_check_x [expr {$left_data_x + $data_width + $pair_gap}]
set right_check_x [expr {$core_x1 - $side_gap - $strip_width}]
set right_data_x [expr {$right_check_x + $check_width + $pair_gap}]
set data_x [list $left_data_x $right_data_x]
set check_x [list $left_check_x $right_check_x]

# Place both tiles of every RAM
set previous_top {}
for {set lane 0} {$lane < $num_lanes} {incr lane} {
  set band_y [expr {$core_y0 + $bottom_gap + $lane * ($band_height + $band_gap)}]
  set bank_y [list [snap $band_y $core_y0 $row_height] \
    [snap [expr {$band_y + $data_height + $channel}] $core_y0 $row_height]]
  for {set copy 0} {$copy < $num_copies} {incr copy} {
    for {set bank 0} {$bank < $num_banks} {incr bank} {
      set data_y [lindex $bank_y $bank]
      if {$bank == 0} {
        set orientation MX
        set check_y [expr {$data_y + $data_height - $check_height}]
      } else {
        set orientation R0
        set check_y $data_y
      }
      set x [snap [lindex $data_x $copy] $core_x0 $site_width]
      place_macro -macro_name [[table_macro $lane $copy $bank 0] getName] \
        -location [list $x $data_y] -orientation $orientation -exact
      set x [snap [lindex $check_x $copy] $core_x0 $site_width]
      place_macro -macro_name [[table_macro $lane $copy $bank 1] getName] \
        -location [list $x $check_y] -orientation $orientation -exact
    }
  }

  # Keep cells out of the narrow gap between neighbouring bands
  if {$previous_top ne ""} {
    foreach x [list $left_data_x $right_data_x] {
      set x [snap $x $core_x0 $site_width]
      odb::dbBlockage_create $block [expr {round($x * $dbu)}] [expr {round($previous_top * $dbu)}] \
        [expr {round(($x + $data_width) * $dbu)}] [expr {round([lindex $bank_y 0] * $dbu)}]
    }
  }
  set previous_top [expr {[lindex $bank_y 1] + $data_height}]
}

# Fix every macro in place
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    $inst setPlacementStatus FIRM
  }
}
