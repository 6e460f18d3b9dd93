nj_axi_protocol_checker.sv
nj_axi_cdc_bridge_checker.sv
nj_axi_err_sub_checker.sv
nj_axi_interconnect_checker.sv
nj_axi_to_tcdm_checker.sv
nj_axi_from_mem32_checker.sv
nj_axi_face_drain_checker.sv
nj_axi_sub_face_drain_checker.sv
nj_axi_bind.sv
nj_axi_to_tcdm_formal_props.sv
nj_axi_to_tcdm_formal_lemmas.sv
nj_axi_interconnect_formal_props.sv
nj_axi_err_sub_formal_props.sv
nj_axi_cdc_bridge_formal_props.sv
nj_axi_formal_bind.sv
