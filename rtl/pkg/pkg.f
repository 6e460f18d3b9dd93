nj_cfg_pkg.sv
nj_pkg.sv
nj_fp_pkg.sv
