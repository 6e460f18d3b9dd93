# nj_core_scoreboard, Depth 8 (edge_main and sensor_node): count equals the busy registers,
# within [0, Depth], full and empty flags, x0 never busy, under the core's allocation and
# release rules. Unbounded: k-induction (smtbmc yices). Run from the repository root:
#   sby -f dv/formal/core_scoreboard.sby -d build/formal/core_scoreboard
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL nj_core_scoreboard.sv nj_core_scoreboard_formal_props.sv nj_core_scoreboard_formal.sv --top nj_core_scoreboard_formal -G Depth=8
prep -top nj_core_scoreboard_formal

[files]
rtl/core/nj_core_scoreboard.sv
dv/assert/core/nj_core_scoreboard_formal_props.sv
dv/formal/nj_core_scoreboard_formal.sv
