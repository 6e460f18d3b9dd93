+define+NJ_CFG_SEL=1
-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/common/common.f
-F ../../../rtl/tech/tech.f
-F ../../../rtl/fpss/fpu.f
-F ../../../dv/assert/fpu/assert.f
../fpu/nj_fpu_tb_if.sv
../fpu/nj_fpu_tb_vec.sv
../fpu/nj_fpu_tb_vec_reader.sv
../fpu/nj_fpu_tb_scoreboard.sv
../fpu/nj_fpu_tb_agent.sv
../fpu/nj_fpu_tb_perf.sv
../fpu/tb_fpu.sv
--top-module tb_fpu
