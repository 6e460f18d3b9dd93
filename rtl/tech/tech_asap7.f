nj_tech_sram_sp_asap7.sv
nj_tech_sram_tp_asap7.sv
