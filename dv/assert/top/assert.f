nj_core_complex_dport_mux_checker.sv
nj_cluster_resets_checker.sv
nj_top_bind.sv
