nj_l0_checker.sv
nj_l1_icache_checker.sv
nj_fetch_bind.sv
