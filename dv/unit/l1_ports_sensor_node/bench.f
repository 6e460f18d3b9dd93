+define+NJ_CFG_SEL=1
-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/common/common.f
-F ../../../rtl/tech/tech.f
-F ../../../rtl/fetch/fetch.f
-F ../../../dv/assert/common/assert.f
-F ../../../dv/assert/fetch/assert.f
tb_l1_ports.sv
--top-module tb_l1_ports
