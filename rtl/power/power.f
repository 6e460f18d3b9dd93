nj_power_axi_mon.sv
nj_power_host_gate.sv
nj_power_qactive.sv
nj_power_mtime.sv
nj_power.sv
