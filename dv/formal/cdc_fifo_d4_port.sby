# nj_cdc_fifo, Depth 4, with the flag flops and the head register (PortFlags, DstHeadReg),
# two free clocks (multiclock on): no overflow or underflow, order and data by a tracked
# element, flags within four edges, with both domain resets from one pin through reset
# synchronizers. Unbounded (abc pdr). Run from the repository root:
#   sby -f dv/formal/cdc_fifo_d4_port.sby -d build/formal/cdc_fifo_d4_port
[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -D FORMAL nj_tech_sync.sv nj_rst_sync.sv nj_cdc_fifo.sv nj_cdc_fifo_formal_props.sv nj_cdc_fifo_formal.sv --top nj_cdc_fifo_formal -G Depth=4 -G DataWidth=2 -G PortFlags=1 -G DstHeadReg=1
prep -top nj_cdc_fifo_formal
memory_map

[files]
rtl/tech/nj_tech_sync.sv
rtl/common/nj_rst_sync.sv
rtl/common/nj_cdc_fifo.sv
dv/assert/common/nj_cdc_fifo_formal_props.sv
dv/formal/nj_cdc_fifo_formal.sv
