nj_power_checker.sv
nj_power_host_gate_checker.sv
nj_power_axi_mon_checker.sv
nj_power_mtime_checker.sv
nj_power_bind.sv
nj_power_formal_props.sv
nj_power_formal_bind.sv
