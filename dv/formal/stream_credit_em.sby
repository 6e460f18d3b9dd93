# nj_stream at edge_main (FIFO depth 4): read credits in use never exceed the free FIFO
# entries, the unit's credit count within the depth, reads loaded only with a free credit,
# and every read response finds a free entry. Unbounded (abc pdr). Run from the
# repository root:
#   sby -f dv/formal/stream_credit_em.sby -d build/formal/stream_credit_em
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL nj_cfg_pkg.sv nj_pkg.sv nj_stream_agen.sv nj_stream_fifo.sv nj_stream.sv nj_stream_formal_props.sv nj_stream_formal.sv --top nj_stream_formal -G CfgSel=0
prep -top nj_stream_formal
memory_map
opt -fast

[files]
rtl/pkg/nj_cfg_pkg.sv
rtl/pkg/nj_pkg.sv
rtl/stream/nj_stream_agen.sv
rtl/stream/nj_stream_fifo.sv
rtl/stream/nj_stream.sv
dv/assert/stream/nj_stream_formal_props.sv
dv/formal/nj_stream_formal.sv
