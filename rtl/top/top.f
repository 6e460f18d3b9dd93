nj_cluster_body.sv
nj_cluster.sv
