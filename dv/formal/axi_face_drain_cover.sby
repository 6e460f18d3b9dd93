# Reachability of the axi_face_drain proof's cover statements (same harness and parameters,
# bounded cover): a drain that absorbs a last R and a B and completes an owed W burst, then
# busy_o falls; after it an R reaching the manager; the drain ending a burst begun in normal
# mode; a W beat waiting across entry into drain mode; a held AW and AR taken in drain mode;
# the AW gate closed with an AW waiting. Run from the repository root:
#   sby -f dv/formal/axi_face_drain_cover.sby -d build/formal/axi_face_drain_cover
[options]
mode cover
depth 20

[engines]
smtbmc yices

[script]
read_slang -D FORMAL nj_fifo.sv nj_axi_face_drain.sv nj_axi_face_drain_formal.sv --top nj_axi_face_drain_formal
prep -top nj_axi_face_drain_formal
memory_map

[files]
rtl/common/nj_fifo.sv
rtl/axi/nj_axi_face_drain.sv
dv/formal/nj_axi_face_drain_formal.sv
