+incdir+../agents/axi
+incdir+../agents/irq
+incdir+../agents/dmi
+incdir+../agents/qch
+incdir+.
../agents/axi/nj_axi_if.sv
../agents/irq/nj_irq_if.sv
../agents/qch/nj_qch_if.sv
../agents/dmi/nj_dmi_if.sv
nj_trace_if.sv
nj_tb_ctl_if.sv
nj_tb_pkg.sv
nj_tcdm_bank_sb.sv
nj_tb_wake_mon.sv
nj_tb_irq_gate_src.sv
nj_tb_dbg_mon.sv
nj_tb_host_bridge_probe.sv
tb_top.sv
