nj_fpu_checker.sv
nj_fpu_bind.sv
