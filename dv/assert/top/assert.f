nj_core_complex_dport_mux_checker.sv
nj_top_bind.sv
