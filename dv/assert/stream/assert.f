nj_stream_checker.sv
nj_stream_rdata_checker.sv
nj_stream_port_mux_checker.sv
nj_stream_bind.sv
nj_stream_formal_props.sv
nj_stream_formal_bind.sv
