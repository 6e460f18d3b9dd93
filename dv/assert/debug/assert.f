nj_debug_checker.sv
nj_core_debug_checker.sv
nj_debug_bind.sv
