nj_fifo_checker.sv
nj_skid_buffer_checker.sv
nj_rr_arbiter_checker.sv
nj_cdc_fifo_checker.sv
nj_cdc_handshake_checker.sv
nj_common_bind.sv
nj_cdc_fifo_formal_props.sv
nj_fifo_formal_props.sv
nj_common_formal_bind.sv
