`verilator_config

// Count coverage in the RTL only. The testbench points are never reported, and
// they double the C++ of the top-level bench.
coverage_off -file "dv/*"
