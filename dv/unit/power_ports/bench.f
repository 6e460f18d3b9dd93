+define+NJ_CFG_SEL=1
+define+NJ_TB_PORTS_ONLY
+incdir+../power
-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/common/common.f
-F ../../../rtl/tech/tech.f
../../../rtl/axi/nj_axi_cdc_bridge.sv
-F ../../../rtl/power/power.f
-F ../../../dv/assert/common/assert.f
../../../dv/assert/axi/nj_axi_protocol_checker.sv
../../../dv/assert/axi/nj_axi_cdc_bridge_checker.sv
-F ../../../dv/assert/power/assert.f
../../agents/qch/nj_qch_if.sv
../../agents/qch/nj_qch_cov.sv
../../agents/qch/nj_qch_monitor.sv
../common/nj_tb_rand_pkg.sv
../power/nj_power_tb_axi_mgr.sv
../power/nj_power_tb_axi_sub.sv
../power/nj_power_tb_ref.sv
../power/tb_power.sv
--top-module tb_power
