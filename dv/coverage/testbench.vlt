`verilator_config

// Count coverage in the RTL only. The testbench points are never reported, and
// they double the C++ of the top-level bench.
coverage_off -file "dv/*"

// The SECDED position functions only ever see constant arguments. Their loop
// points keep Verilator from folding them, which left every decoder with about
// 130,000 counter increments per evaluation and tripled the top-level C++.
// The exclusion list gives the reason, and the report checks these ranges
// against the function bodies.
coverage_off -file "rtl/common/hsl_secded_dec.sv" -lines 21-35
coverage_off -file "rtl/common/hsl_secded_enc.sv" -lines 19-33
