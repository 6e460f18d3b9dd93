# nj_cdc_fifo, Depth 4, with the flag flops and the head register (PortFlags, DstHeadReg),
# two free clocks (multiclock on), synchronizers with metastability (the formal model
# dv/formal/nj_tech_sync.sv in place of the tech wrapper's: a pointer bit that changed just
# before a sampling edge may enter a destination cycle late): no overflow or underflow,
# order and data by a tracked element, flags within four edges, with both domain resets
# from one pin through reset synchronizers (their release may be a cycle late too).
# Unbounded (abc pdr). Run from the repository root:
#   sby -f dv/formal/cdc_fifo_d4_port_meta.sby -d build/formal/cdc_fifo_d4_port_meta
[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_verilog -formal -sv nj_formal_meta_sample.sv
read_slang -D FORMAL nj_tech_sync.sv nj_rst_sync.sv nj_cdc_fifo.sv nj_cdc_fifo_formal_props.sv nj_cdc_fifo_formal.sv --top nj_cdc_fifo_formal -G Depth=4 -G DataWidth=2 -G PortFlags=1 -G DstHeadReg=1
prep -top nj_cdc_fifo_formal
memory_map

[files]
dv/formal/nj_formal_meta_sample.sv
dv/formal/nj_tech_sync.sv
rtl/common/nj_rst_sync.sv
rtl/common/nj_cdc_fifo.sv
dv/assert/common/nj_cdc_fifo_formal_props.sv
dv/formal/nj_cdc_fifo_formal.sv
