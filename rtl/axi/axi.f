nj_axi_burst_gen.sv
nj_axi_cdc_bridge.sv
nj_axi_err_sub.sv
nj_axi_rsp_mux.sv
nj_axi_interconnect.sv
nj_axi_to_tcdm.sv
nj_axi_from_mem32.sv
nj_axi_face_drain.sv
nj_axi_sub_face_drain.sv
