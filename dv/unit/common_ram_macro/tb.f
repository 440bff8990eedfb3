+incdir+dv/unit/common
+define+HSL_RAM_MACROS
+define+FUNCTIONAL
+incdir+rtl/common
-y ${PDK_ROOT}/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
+libext+.v
${PDK_ROOT}/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v
rtl/common/hsl_ram_sp.sv
rtl/common/hsl_ram_sp_macro.sv
rtl/common/hsl_ram_sp_tile.sv
dv/tb/hsl_tb_random_pkg.sv
dv/unit/common_ram/ram_bench.sv
dv/unit/common_ram/tb.sv
