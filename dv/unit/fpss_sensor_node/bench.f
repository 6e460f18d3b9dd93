+define+NJ_CFG_SEL=1
-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/common/common.f
-F ../../../rtl/tech/tech.f
-F ../../../rtl/fpss/fpss.f
-F ../../../dv/assert/common/assert.f
-F ../../../dv/assert/fpu/assert.f
-F ../../../dv/assert/fpss/assert.f
../common/nj_tb_rand_pkg.sv
../stream/nj_stream_tb_mem.sv
../fpss/tb_fpss.sv
--top-module tb_fpss
