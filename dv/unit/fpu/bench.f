+define+NJ_CFG_SEL=0
-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/common/common.f
-F ../../../rtl/tech/tech.f
-F ../../../rtl/fpss/fpu.f
-F ../../../dv/assert/fpu/assert.f
nj_fpu_tb_if.sv
nj_fpu_tb_vec.sv
nj_fpu_tb_vec_reader.sv
nj_fpu_tb_scoreboard.sv
nj_fpu_tb_agent.sv
nj_fpu_tb_perf.sv
tb_fpu.sv
--top-module tb_fpu
