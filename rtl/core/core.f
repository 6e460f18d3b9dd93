nj_core_pkg.sv
nj_core_decoder.sv
nj_core_decode.sv
nj_core_regfile.sv
nj_core_scoreboard.sv
nj_core_alu.sv
nj_core_fetch.sv
nj_core_exec_ctrl.sv
nj_core_csr.sv
nj_core_lsu.sv
nj_core_caq.sv
nj_core_mul.sv
nj_core_div.sv
nj_core_wb.sv
nj_core_offload.sv
nj_core_scfg.sv
nj_core_status.sv
nj_core_exec.sv
nj_core_debug.sv
nj_core.sv
