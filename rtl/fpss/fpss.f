-F fpu.f
nj_fpss_seq.sv
nj_fpss_issue.sv
nj_fpss_fpu_req.sv
nj_fpss_hazard.sv
nj_fpss_regfile.sv
nj_fpss_lsu.sv
nj_fpss_wb.sv
nj_fpss_sync.sv
nj_fpss_csr.sv
nj_fpss.sv
