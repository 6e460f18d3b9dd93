nj_cluster_periph_demux.sv
nj_cluster_resets.sv
nj_cluster_soc_face.sv
nj_cluster_sys_ctrl.sv
nj_cluster_body.sv
nj_cluster.sv
