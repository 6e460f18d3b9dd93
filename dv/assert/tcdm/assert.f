nj_tcdm_xbar_checker.sv
nj_tcdm_bank_formal_props.sv
nj_tcdm_bank_checker.sv
nj_tcdm_ctrl_checker.sv
nj_tcdm_bind.sv
nj_tcdm_bank_ecc_formal_props.sv
nj_tcdm_arbiter_formal_props.sv
nj_tcdm_formal_bind.sv
