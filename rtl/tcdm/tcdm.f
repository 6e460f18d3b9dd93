nj_tcdm_arbiter.sv
nj_tcdm_xbar_req_mux.sv
nj_tcdm_xbar_rsp_mux.sv
nj_tcdm_xbar.sv
nj_tcdm_amo_alu.sv
nj_tcdm_bank_scrub.sv
nj_tcdm_bank.sv
nj_tcdm_ecc_report.sv
nj_tcdm_ctrl.sv
nj_tcdm.sv
