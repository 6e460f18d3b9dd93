nj_fpss_pkg.sv
nj_fpu_round.sv
nj_fpu_denorm.sv
nj_fpu_csa_tree.sv
nj_fpu_fma_lane.sv
nj_fpu_fma.sv
nj_fpu_noncomp_lane.sv
nj_fpu_noncomp.sv
nj_fpu_conv.sv
nj_fpu_divsqrt_lane.sv
nj_fpu_divsqrt.sv
nj_fpu.sv
