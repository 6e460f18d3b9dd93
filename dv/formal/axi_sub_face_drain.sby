# nj_axi_sub_face_drain at IdWidth 2, MaxRdOpen 3, MaxWrOpen 3, the full 8-bit lengths, R
# data reduced to 2 bits by assumption: the SoC side keeps the AXI4 rules in both modes and
# across the changes (B and R held with a stable payload; one B per accepted AW after its
# W burst, len + 1 R beats per accepted AR with RLAST on the last, in acceptance order,
# none without an accepted transaction; WREADY exactly "W register empty or its beat
# leaving", at most one beat ahead of its AW; at most MaxRdOpen and MaxWrOpen open); drain
# mode: no bridge-side valid or ready, owed beats dropped from the register one per cycle,
# a beat not owed kept, every answer not kept from normal mode SLVERR with R data 0; normal
# mode: AW, AR, B, R pass but for the gates, bridge W exactly the registered beat while
# owed, equal to the SoC's; the unit's counts, tables and W register equal the harness's;
# open_o and busy_o exact, open_o once low stays low in drain mode; with RREADY and BREADY
# high and the owed W beats not yet taken presented, open_o low max(256 MaxRdOpen,
# 257 MaxWrOpen + 1) cycles into drain mode. Unbounded (k-induction, smtbmc yices, depth 3,
# with the harness's lemmas). Run from the repository root:
#   sby -f dv/formal/axi_sub_face_drain.sby -d build/formal/axi_sub_face_drain
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL nj_cfg_pkg.sv nj_pkg.sv nj_fifo.sv nj_axi_sub_face_drain.sv nj_axi_sub_face_drain_formal.sv --top nj_axi_sub_face_drain_formal
prep -top nj_axi_sub_face_drain_formal
memory_map

[files]
rtl/pkg/nj_cfg_pkg.sv
rtl/pkg/nj_pkg.sv
rtl/common/nj_fifo.sv
rtl/axi/nj_axi_sub_face_drain.sv
dv/formal/nj_axi_sub_face_drain_formal.sv
