nj_cluster.sv
