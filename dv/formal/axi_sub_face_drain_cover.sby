# Reachability of the axi_sub_face_drain proof's cover statements (same harness and
# parameters, bounded cover): drain mode entered with a kept R, with a kept B, with owed W
# beats of a burst already begun and with a partial read burst; a W beat taken ahead of
# its AW; drain mode entered with such a beat waiting in the W register, and that beat
# forwarded to the bridge after the release; a drain entered with the first four and
# answered whole (open_o falls); normal mode again after it with a read answered by the
# bridge. Run from the repository root:
#   sby -f dv/formal/axi_sub_face_drain_cover.sby -d build/formal/axi_sub_face_drain_cover
[options]
mode cover
depth 24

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
