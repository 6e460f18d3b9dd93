+define+NJ_CFG_SEL=1
+define+NJ_TB_PORTS_ONLY
+incdir+../core
-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/common/common.f
-F ../../../rtl/tech/tech.f
-F ../../../rtl/core/core.f
-F ../../../dv/assert/common/assert.f
../../../rtl/debug/nj_debug_pkg.sv
-F core_checkers.f
../common/nj_tb_rand_pkg.sv
../core/nj_core_tb_imem.sv
../core/nj_core_tb_tcdm.sv
../core/nj_core_tb_mem32.sv
../core/nj_core_tb_offload.sv
../core/nj_core_tb_scfg.sv
../core/nj_core_tb_trace_sb.sv
../core/nj_core_tb_perf.sv
../core/tb_core.sv
--top-module tb_core
