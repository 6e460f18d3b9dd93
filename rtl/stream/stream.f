nj_stream_fifo.sv
nj_stream_agen.sv
nj_stream.sv
