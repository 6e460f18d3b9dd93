nj_fpss_checker.sv
nj_fpss_bind.sv
