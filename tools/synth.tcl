# Synthesis script: reads the settings that synth.sh writes

source [lindex $argv 0]

# Read libraries and layout views
set_thread_count $threads
set_build_cache $cache_dir
foreach lib $libs {
  read_liberty -dont_use $dont_use $lib
}
foreach lef $lefs {
  read_lef $lef
}

# Read the design
set read_args [list -top $top]
foreach dir $includes {
  lappend read_args -include $dir
}
foreach name $defines {
  lappend read_args -define $name
}
foreach param $params {
  lappend read_args -parameter $param
}
read_rtl {*}$read_args {*}$sources

# Build the units apart, each place once, to bound the memory of one build
if {[llength $keep_modules]} {
  set_keep_hierarchy -ports $keep_modules
}

# Registers hold the value of the text, so that netlist names match the RTL
set_design_rules -same_polarity
read_sdc $sdc

set synth_args [list -effort $effort]
if {$stages} {
  lappend synth_args -stages $out_dir/stages
}
synthesize {*}$synth_args

# Write the reports and the netlist
report_results > $out_dir/results.rpt
report_cell_usage -flat > $out_dir/cells.rpt
report_cell_usage > $out_dir/cells_by_module.rpt
report_checks -path_count 200 -format end > $out_dir/estimate_paths.rpt
write_register_record -flat $out_dir/registers.tsv
write_netlist -flat -paths $out_dir/$top.v
