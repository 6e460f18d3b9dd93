nj_core_complex_dport_mux.sv
nj_core_complex_pulse_hold.sv
nj_core_complex.sv
