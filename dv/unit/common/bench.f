-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/common/common.f
-F ../../../rtl/tech/tech.f
-F ../../../dv/assert/common/assert.f
tb_common_pkg.sv
tb_common_fifo.sv
tb_common_skid.sv
tb_common_arb.sv
tb_common_cdc_fifo.sv
tb_common_cdc_sync.sv
tb_common_cdc_hs.sv
tb_common_rst_sync.sv
tb_common_lzc.sv
tb_common_sram_sp.sv
tb_common_sram_tp.sv
tb_common_clk_gate.sv
../../formal/nj_fifo_formal.sv
../../formal/nj_rr_arbiter_formal.sv
../../formal/nj_cdc_handshake_formal.sv
../../formal/nj_cdc_sync_formal.sv
tb_common_props.sv
tb_common.sv
--top-module tb_common
