# nj_dma_lane, RspDepth 4 (both configurations): credits plus reads in flight equal
# RspDepth, credits within [0, RspDepth], a read requested only with a credit, and every
# read response finds room in the response FIFO. Unbounded (abc pdr). Run from the
# repository root:
#   sby -f dv/formal/dma_lane.sby -d build/formal/dma_lane
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL nj_cfg_pkg.sv nj_pkg.sv nj_dma_pkg.sv nj_fifo.sv nj_skid_buffer.sv nj_rr_arbiter.sv nj_dma_lane.sv nj_dma_lane_formal_props.sv nj_dma_lane_formal.sv --top nj_dma_lane_formal -G RspDepth=4
prep -top nj_dma_lane_formal
memory_map
opt -fast

[files]
rtl/pkg/nj_cfg_pkg.sv
rtl/pkg/nj_pkg.sv
rtl/dma/nj_dma_pkg.sv
rtl/common/nj_fifo.sv
rtl/common/nj_skid_buffer.sv
rtl/common/nj_rr_arbiter.sv
rtl/dma/nj_dma_lane.sv
dv/assert/dma/nj_dma_lane_formal_props.sv
dv/formal/nj_dma_lane_formal.sv
