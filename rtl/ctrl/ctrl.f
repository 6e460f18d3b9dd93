nj_ctrl_pkg.sv
gen/nj_ctrl_regs_pkg.sv
gen/nj_ctrl_regs.sv
nj_ctrl_reg_arb.sv
nj_ctrl_hart_port.sv
nj_ctrl_axi_port.sv
nj_ctrl_barrier.sv
nj_ctrl_wake.sv
nj_ctrl_timer.sv
nj_ctrl_perf.sv
nj_ctrl_hart_regs.sv
nj_ctrl_ecc.sv
nj_ctrl.sv
