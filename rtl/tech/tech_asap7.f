nj_tech_sram_sp_asap7.sv
