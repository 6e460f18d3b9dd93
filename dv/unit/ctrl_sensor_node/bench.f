-GCfgSel=1
+define+NJ_TB_PORTS_ONLY
+incdir+../ctrl
-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/common/common.f
-F ../../../rtl/tech/tech.f
-F ../../../rtl/ctrl/ctrl.f
-F ../../../dv/assert/common/assert.f
-F ../../../dv/assert/ctrl/assert.f
../ctrl/tb_ctrl.sv
--top-module tb_ctrl
