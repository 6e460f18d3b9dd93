+define+NJ_CFG_SEL=0
-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/common/common.f
-F ../../../rtl/tech/tech.f
-F ../../../rtl/tcdm/tcdm.f
-F ../../../dv/assert/common/assert.f
-F ../../../dv/assert/tcdm/assert.f
../common/nj_tb_rand_pkg.sv
tb_tcdm.sv
--top-module tb_tcdm
