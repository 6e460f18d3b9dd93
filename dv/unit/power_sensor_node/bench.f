+define+NJ_CFG_SEL=1
+incdir+../power
../power/power_cov_scope.vlt
-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/common/common.f
-F ../../../rtl/tech/tech.f
../../../rtl/axi/nj_axi_cdc_bridge.sv
-F ../../../rtl/power/power.f
../../../rtl/debug/nj_debug_pkg.sv
-F ../../../rtl/fetch/fetch.f
-F ../../../rtl/core/core.f
-F ../../../rtl/fpss/fpss.f
-F ../../../rtl/stream/stream.f
-F ../../../rtl/top/core_complex.f
-F ../../../dv/assert/common/assert.f
../../../dv/assert/axi/nj_axi_protocol_checker.sv
../../../dv/assert/axi/nj_axi_cdc_bridge_checker.sv
-F ../../../dv/assert/power/assert.f
-F ../../../dv/assert/fetch/assert.f
-F ../../../dv/assert/core/assert.f
-F ../../../dv/assert/fpu/assert.f
-F ../../../dv/assert/fpss/assert.f
-F ../../../dv/assert/stream/assert.f
-F ../../../dv/assert/top/assert.f
-F ../../../dv/assert/debug/assert.f
../common/nj_tb_rand_pkg.sv
../core/nj_core_tb_tcdm.sv
../core/nj_core_tb_mem32.sv
../../agents/qch/nj_qch_if.sv
../../agents/qch/nj_qch_cov.sv
../../agents/qch/nj_qch_monitor.sv
../power/nj_power_tb_axi_mgr.sv
../power/nj_power_tb_axi_sub.sv
../power/nj_power_tb_ref.sv
../power/nj_power_tb_cc.sv
../power/tb_power.sv
--top-module tb_power
