# nj_dma_cdc_bridge at DataWidth 128 (sensor_node), Depth 8 and RDepth 16 (nj_dma's instance),
# every nj_cdc_fifo read as its contract model (dv/formal/models/nj_cdc_fifo.sv: free
# flags and data constrained by what the cdc_fifo_* proofs prove of the RTL), two free
# clocks (multiclock on), both domain resets from one pin through reset synchronizers
# (synchronizer model with a late first stage): per channel on the bridge's two faces no
# beat created or lost (no overflow or underflow), order and payload of a tracked beat (the
# fields' first and last bits), the head presented and ready back within four edges (the
# bound of PortFlags); what is proved is the bridge's own logic: channel packing, and the
# clocks and resets of each FIFO. No interface rule assumed. Unbounded (k-induction; the
# harness's lemmas equate the faces' auxiliary state with the models'). Run from the
# repository root:
#   sby -f dv/formal/dma_cdc_bridge_sn.sby -d build/formal/dma_cdc_bridge_sn
[options]
mode prove
multiclock on
depth 3

[engines]
smtbmc yices

[script]
read_verilog -formal -sv nj_formal_meta_sample.sv nj_formal_anyseq.sv
read_slang -D FORMAL nj_cfg_pkg.sv nj_pkg.sv nj_dma_pkg.sv nj_tech_sync.sv nj_rst_sync.sv nj_cdc_fifo.sv nj_dma_cdc_bridge.sv nj_cdc_fifo_formal_props.sv nj_dma_cdc_bridge_formal.sv --top nj_dma_cdc_bridge_formal -G DataWidth=128 -G Group=0
prep -top nj_dma_cdc_bridge_formal

[files]
dv/formal/nj_formal_meta_sample.sv
dv/formal/models/nj_formal_anyseq.sv
dv/formal/nj_tech_sync.sv
rtl/pkg/nj_cfg_pkg.sv
rtl/pkg/nj_pkg.sv
rtl/dma/nj_dma_pkg.sv
rtl/common/nj_rst_sync.sv
dv/formal/models/nj_cdc_fifo.sv
rtl/dma/nj_dma_cdc_bridge.sv
dv/assert/common/nj_cdc_fifo_formal_props.sv
dv/formal/nj_dma_cdc_bridge_formal.sv
