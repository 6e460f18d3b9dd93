nj_l0_lru.sv
nj_l0.sv
nj_l1_icache_lookup.sv
nj_l1_icache_repl.sv
nj_l1_icache_mshr.sv
nj_l1_icache.sv
