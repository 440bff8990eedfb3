# Correlation macro placement

# Each region of the correlation unit owns one horizontal band of the die, in
# region order from the bottom, so that a lane lies between its own store
# regions and next to the bands of its neighbours. The bottom store's two
# banks of the region sit at the left edge and the top store's at the right
# edge. Bank 0 is mirrored so that its pins face up and bank 1 faces down, and
# both open onto one channel of standard cells.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x0 [expr {double([$core xMin]) / $dbu}]
set core_y0 [expr {double([$core yMin]) / $dbu}]
set core_x1 [expr {double([$core xMax]) / $dbu}]
set core_y1 [expr {double([$core yMax]) / $dbu}]

set num_regions 8
set num_layers 2
set num_banks 2

# Space between the die edge and the columns for pins and vertical wires
set side_gap 30.24
# Channel of standard cells between the two banks of one store region
set channel 83.16

# Index the macros by their instance names without escapes
set correlation_macro_insts [dict create]
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    dict set correlation_macro_insts [string map {\\ {}} [$inst getName]] $inst
  }
}

# Return the macro of one store bank
proc correlation_macro {layer region bank} {
  set prefix "g_store\[$layer\].u_store.g_region\[$region\].u_region.g_ram\[$bank\].u_ram."
  set found {}
  dict for {name inst} $::correlation_macro_insts {
    if {[string first $prefix $name] == 0} {
      lappend found $inst
    }
  }
  if {[llength $found] != 1} {
    error "correlation macros: [llength $found] macros for layer $layer region $region bank $bank"
  }
  return [lindex $found 0]
}

# Snap a coordinate onto the site grid of the core
proc snap {value origin step} {
  return [expr {$origin + round(($value - $origin) / $step) * $step}]
}

set site_width 0.48
set row_height 3.78

set expected [expr {$num_regions * $num_layers * $num_banks}]
if {[dict size $correlation_macro_insts] != $expected} {
  error "correlation macros: [dict size $correlation_macro_insts] macros, $expected expected"
}

set sample [[correlation_macro 0 0 0] getMaster]
set macro_width [expr {double([$sample getWidth]) / $dbu}]
set macro_height [expr {double([$sample getHeight]) / $dbu}]
set pair_height [expr {2 * $macro_height + $channel}]
set band_height [expr {($core_y1 - $core_y0) / $num_regions}]
set middle [expr {$core_x1 - $core_x0 - 2 * ($side_gap + $macro_width)}]
if {$band_height < $pair_height + 40 || $middle < 1000} {
  error "correlation macros: core too small, band $band_height um, middle $middle um"
}
puts "correlation macros: band $band_height um, pair $pair_height um, middle $middle um"

# Left edges of the bottom store column and the top store column
set column_x [list [snap [expr {$core_x0 + $side_gap}] $core_x0 $site_width] \
  [snap [expr {$core_x1 - $side_gap - $macro_width}] $core_x0 $site_width]]

# Place both banks of every store region
for {set region 0} {$region < $num_regions} {incr region} {
  set pair_y [expr {$core_y0 + $region * $band_height + ($band_height - $pair_height) / 2}]
  set bank_y [list [snap $pair_y $core_y0 $row_height] \
    [snap [expr {$pair_y + $macro_height + $channel}] $core_y0 $row_height]]
  for {set layer 0} {$layer < $num_layers} {incr layer} {
    for {set bank 0} {$bank < $num_banks} {incr bank} {
      set orientation [expr {$bank == 0 ? "MX" : "R0"}]
      place_macro -macro_name [[correlation_macro $layer $region $bank] getName] \
        -location [list [lindex $column_x $layer] [lindex $bank_y $bank]] \
        -orientation $orientation -exact
    }
  }
}

# Fix every macro in place
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    $inst setPlacementStatus FIRM
  }
}
