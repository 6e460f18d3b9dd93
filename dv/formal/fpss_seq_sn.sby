# nj_fpss_seq at sensor_node (4-entry repetition buffer, 8-entry input queue), properties of
# nj_fpss_seq_formal_props (dv/assert/fpss) against the FREP reference nj_fpss_seq_ref
# (dv/formal/models): every S0 output as the reference expands the popped stream (plain
# entries once and in order, frep.o and frep.i bodies with staggering, cut captures, abort
# and the two discard counts, against the offload stream too), no pop of an empty queue,
# idle_o, progress without bubbles.
# Unbounded: k-induction (smtbmc bitwuzla, depth 2) with the harness's lemmas. Run from the
# repository root:
#   sby -f dv/formal/fpss_seq_sn.sby -d build/formal/fpss_seq_sn
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL nj_cfg_pkg.sv nj_pkg.sv nj_fp_pkg.sv nj_fpss_pkg.sv nj_fpss_seq.sv nj_fpss_seq_ref.sv nj_fpss_seq_formal_props.sv nj_fpss_seq_formal.sv --top nj_fpss_seq_formal -G CfgSel=1
prep -top nj_fpss_seq_formal
memory_map
opt -fast

[files]
rtl/pkg/nj_cfg_pkg.sv
rtl/pkg/nj_pkg.sv
rtl/pkg/nj_fp_pkg.sv
rtl/fpss/nj_fpss_pkg.sv
rtl/fpss/nj_fpss_seq.sv
dv/formal/models/nj_fpss_seq_ref.sv
dv/assert/fpss/nj_fpss_seq_formal_props.sv
dv/formal/nj_fpss_seq_formal.sv
