-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/common/common.f
-F ../../../rtl/tech/tech.f
-F ../../../rtl/core/core.f
-F ../../../dv/assert/common/assert.f
-F ../../../dv/assert/core/assert.f
../../../rtl/debug/nj_debug_pkg.sv
-F ../../../dv/assert/debug/assert.f
+incdir+.
../common/nj_tb_rand_pkg.sv
nj_core_tb_imem.sv
nj_core_tb_tcdm.sv
nj_core_tb_mem32.sv
nj_core_tb_offload.sv
nj_core_tb_scfg.sv
nj_core_tb_trace_sb.sv
nj_core_tb_perf.sv
tb_core.sv
--top-module tb_core
