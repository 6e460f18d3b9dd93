nj_core_checker.sv
nj_core_bind.sv
