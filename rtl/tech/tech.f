nj_tech_sync.sv
nj_tech_clk_gate.sv
nj_tech_sram_sp.sv
nj_tech_sram_tp.sv
