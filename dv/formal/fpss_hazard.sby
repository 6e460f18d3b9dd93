# nj_fpss_hazard (one build for both configurations: the module has no parameter), one FP
# register followed (a free constant): its pending bit set exactly while a writer of it is
# in flight under the issue stage's WAW rules (a set beside a clear leaves it set; an
# overtaking set keeps it across the overtaken writer's port-A write), clr_a_eff_o and
# clr_a_skip_o telling the overtaken writer's write from an effective one. Unbounded (abc
# pdr). Run from the repository root:
#   sby -f dv/formal/fpss_hazard.sby -d build/formal/fpss_hazard
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL nj_fpss_hazard.sv nj_fpss_hazard_formal.sv --top nj_fpss_hazard_formal
prep -top nj_fpss_hazard_formal

[files]
rtl/fpss/nj_fpss_hazard.sv
dv/formal/nj_fpss_hazard_formal.sv
