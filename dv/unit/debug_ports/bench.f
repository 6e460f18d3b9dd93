+define+NJ_CFG_SEL=1
+incdir+.
-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/common/common.f
-F ../../../rtl/tech/tech.f
-F ../../../rtl/debug/debug.f
-F ../../../dv/assert/common/assert.f
-F ../../../dv/assert/debug/assert.f
nj_debug_tb_ref_pkg.sv
nj_debug_tb_hart.sv
tb_debug_ports.sv
--top-module tb_debug_ports
