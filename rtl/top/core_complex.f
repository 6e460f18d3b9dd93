nj_core_complex_dport_mux.sv
nj_core_complex.sv
