+define+NJ_CFG_SEL=1
-F ../axi_path/axi_path_rtl.f
-F ../../../dv/assert/common/assert.f
-F ../../../dv/assert/axi/assert.f
-F ../../../dv/assert/tcdm/assert.f
// The bridge checkers that tb_axi_path instantiates, found here by module name when the
// netlist smoke test (make pnr-smoke) leaves out the AXI unit's assert.f.
+incdir+../../../dv/assert/axi
../axi_path/nj_axi_txn.sv
../axi_path/tb_axi_path.sv
--top-module tb_axi_path
