# nj_fifo, Depth 3 (not a power of two), FallThrough off: level bound and shadow level,
# no overflow or underflow, pop order by a tracked element. Paths are relative to the
# repository root, where it runs:
#   sby -f dv/formal/fifo_d3.sby -d build/formal/fifo_d3
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL nj_fifo.sv nj_fifo_formal_props.sv nj_fifo_formal.sv --top nj_fifo_formal -G Depth=3 -G FallThrough=0
prep -top nj_fifo_formal
memory_map

[files]
rtl/common/nj_fifo.sv
dv/assert/common/nj_fifo_formal_props.sv
dv/formal/nj_fifo_formal.sv
