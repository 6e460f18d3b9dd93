# nj_fpss_wb, Flen 64 and 3 streams (edge_main): every FPU result written once to the
# destination its tag names (port A with the NaN-box of tag[7], the push port of its stream,
# or the sync path), its flags to fflags; the trace queue without overflow (at most
# MaxOwed = 8 FP register writers in flight), one record per cycle while it holds one, and a
# tracked record of port A or B shown once, in order, with its rd and data. Unbounded
# (k-induction, smtbmc yices, depth 4). Run from the repository root:
#   sby -f dv/formal/fpss_wb_em.sby -d build/formal/fpss_wb_em
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL nj_cfg_pkg.sv nj_pkg.sv nj_fp_pkg.sv nj_fpss_pkg.sv nj_fpss_wb.sv nj_fpss_wb_formal.sv --top nj_fpss_wb_formal -G Flen=64 -G NumStreams=3
prep -top nj_fpss_wb_formal
memory_map

[files]
rtl/pkg/nj_cfg_pkg.sv
rtl/pkg/nj_pkg.sv
rtl/pkg/nj_fp_pkg.sv
rtl/fpss/nj_fpss_pkg.sv
rtl/fpss/nj_fpss_wb.sv
dv/formal/nj_fpss_wb_formal.sv
