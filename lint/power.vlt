`verilator_config
// The outstanding-transaction monitors and the QACTIVE counters observe only the valid,
// ready and last bits of the AXI ports they watch; addresses and data pass them by.
lint_off -rule UNUSEDSIGNAL -file "*rtl/power/nj_power_axi_mon.sv" -match "*axi_*_i*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/power/nj_power_qactive.sv" -match "*soc_host_*_i*"
