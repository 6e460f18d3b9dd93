nj_stream_checker.sv
nj_stream_bind.sv
