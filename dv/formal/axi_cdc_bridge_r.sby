# nj_axi_cdc_bridge, its R channel (one proof per channel; Channels=16), Depth and RDepth 8
# (both cluster instances), the nj_pkg payload (its first and last bit seen by the
# properties: data abstraction in the harness), two free clocks (multiclock on),
# synchronizers with metastability (the formal model dv/formal/nj_tech_sync.sv), both
# domain resets from one pin through reset synchronizers: on the subordinate face (source clock)
# R valid held until ready with a stable payload and low in reset; no beat created or lost
# (no overflow or underflow), order and payload of a tracked beat, the beat at the head
# presented and ready back within the synchronizer latency. No interface rule assumed.
# Unbounded (abc pdr). Run from the repository root:
#   sby -f dv/formal/axi_cdc_bridge_r.sby -d build/formal/axi_cdc_bridge_r
[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_verilog -formal -sv nj_formal_meta_sample.sv
read_slang -D FORMAL nj_cfg_pkg.sv nj_pkg.sv nj_tech_sync.sv nj_rst_sync.sv nj_cdc_fifo.sv nj_axi_cdc_bridge.sv nj_cdc_fifo_formal_props.sv nj_axi_cdc_bridge_formal_props.sv nj_axi_cdc_bridge_formal.sv --top nj_axi_cdc_bridge_formal -G Channels=16
prep -top nj_axi_cdc_bridge_formal
memory_map

[files]
dv/formal/nj_formal_meta_sample.sv
dv/formal/nj_tech_sync.sv
rtl/pkg/nj_cfg_pkg.sv
rtl/pkg/nj_pkg.sv
rtl/common/nj_rst_sync.sv
rtl/common/nj_cdc_fifo.sv
rtl/axi/nj_axi_cdc_bridge.sv
dv/assert/common/nj_cdc_fifo_formal_props.sv
dv/assert/axi/nj_axi_cdc_bridge_formal_props.sv
dv/formal/nj_axi_cdc_bridge_formal.sv
