nj_ctrl_checker.sv
nj_ctrl_reg_arb_checker.sv
nj_ctrl_ecc_checker.sv
nj_ctrl_ready_checker.sv
nj_ctrl_timer_checker.sv
nj_ctrl_bind.sv
