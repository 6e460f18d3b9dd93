// nj_dma_tb_pkg: classes of the DMA unit bench: the project's AXI memory agent (with its
// settings and coverage) and the bench's reference model.
package nj_dma_tb_pkg;
  `include "nj_axi_mem_cfg.sv"
  `include "nj_axi_mem_probe.sv"
  `include "nj_axi_cov.sv"
  `include "nj_axi_mem_agent.sv"
  `include "nj_dma_tb_ref.sv"
endpackage
