nj_dma_pkg.sv
gen/nj_dma_regs_pkg.sv
gen/nj_dma_regs.sv
nj_dma_hart_port.sv
nj_dma_stage.sv
nj_dma_launch.sv
nj_dma_front.sv
nj_dma_agen.sv
nj_dma_burst.sv
nj_dma_head_fifo.sv
nj_dma_rows.sv
nj_dma_ax_issue.sv
nj_dma_axi_rd.sv
nj_dma_axi_wr.sv
nj_dma_cdc_bridge.sv
nj_dma_realign.sv
nj_dma_lane.sv
nj_dma_tcdm.sv
nj_dma_cpl.sv
nj_dma.sv
