nj_fifo.sv
nj_skid_buffer.sv
nj_rr_arbiter.sv
nj_cdc_fifo.sv
nj_cdc_sync.sv
nj_cdc_handshake.sv
nj_rst_sync.sv
nj_lzc.sv
nj_ecc_pkg.sv
nj_ecc_secded_enc.sv
nj_ecc_secded_dec.sv
