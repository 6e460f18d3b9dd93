nj_dma_handshake_checker.sv
nj_dma_axi_checker.sv
nj_dma_lane_checker.sv
nj_dma_tcdm_checker.sv
nj_dma_head_fifo_checker.sv
nj_dma_launch_checker.sv
nj_dma_checker.sv
nj_dma_hart_port_checker.sv
nj_cluster_periph_demux_checker.sv
nj_dma_bind.sv
nj_dma_axi_rd_formal_props.sv
nj_dma_axi_wr_formal_props.sv
nj_dma_lane_formal_props.sv
nj_dma_formal_bind.sv
