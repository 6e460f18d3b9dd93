# nj_axi_face_drain at AxWidth 8, DataWidth 8, BWidth 2, RWidth 4, MaxOpen 3, MaxWrOpen 2:
# SoC-face AW, W and AR held with a stable payload (into drain mode too); W beats only for
# a presented AW, len + 1 per burst with WLAST on the last; normal mode passes every
# channel; drain mode: the manager face idle, no new AW or AR, owed W beats with WSTRB and
# WDATA 0, B and R absorbed; no answer to a transaction of before the drain reaches the
# manager; busy_o exactly drain mode with something open or owed; the unit's counts equal
# the harness's. Unbounded (abc pdr). Run from the repository root:
#   sby -f dv/formal/axi_face_drain.sby -d build/formal/axi_face_drain
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL nj_fifo.sv nj_axi_face_drain.sv nj_axi_face_drain_formal.sv --top nj_axi_face_drain_formal
prep -top nj_axi_face_drain_formal
memory_map

[files]
rtl/common/nj_fifo.sv
rtl/axi/nj_axi_face_drain.sv
dv/formal/nj_axi_face_drain_formal.sv
