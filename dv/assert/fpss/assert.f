nj_fpss_checker.sv
nj_fpss_bind.sv
../../formal/models/nj_fpss_seq_ref.sv
nj_fpss_seq_formal_props.sv
nj_fpss_formal_bind.sv
