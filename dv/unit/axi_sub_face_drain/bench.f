-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/common/common.f
-F ../../../rtl/tech/tech.f
-F ../../../rtl/axi/axi.f
-F ../../../dv/assert/common/assert.f
-F ../../../dv/assert/axi/assert.f
../common/nj_tb_rand_pkg.sv
nj_sub_drain_tb_pkg.sv
nj_sub_drain_tb_mgr.sv
nj_sub_drain_tb_sub.sv
nj_sub_drain_tb_chk.sv
nj_sub_drain_tb_rst.sv
nj_sub_drain_tb_seq.sv
nj_sub_drain_tb_env.sv
tb_axi_sub_face_drain.sv
--top-module tb_axi_sub_face_drain
