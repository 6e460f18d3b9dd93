nj_debug_pkg.sv
nj_debug_dmi.sv
nj_debug_ctrl.sv
nj_debug_abstract.sv
nj_debug.sv
