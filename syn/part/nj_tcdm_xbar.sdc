# Timing of the TCDM crossbar partition at the 500 MHz cluster clock (ASAP7, units ps), with
# the budgets of its real neighbours instead of the generic partition budget: the masters'
# requests, the hold and the banks' busy leave registers; a bank's s2 response arrives after
# its SRAM output register and correction; the grant pops the master's request queue late
# in its cycle; requests go straight into the bank input registers and responses into the
# masters' input registers (interfaces chapter: the grant and the response mux are the two
# signals between units that do not leave a register).
set clk_period 2000
create_clock -name clk -period $clk_period [get_ports clk_i]
# The reset is asynchronous at the flops and leaves the cluster's reset synchronizer; its
# tree is built after placement, so synthesis does not time it.
set_false_path -from [get_ports rst_ni]
set_input_delay 100 -clock clk [delete_from_list [all_inputs -no_clocks] [get_ports {rst_ni}]]
set_input_delay 900 -clock clk [get_ports {bank_rsp_i}]
set_output_delay 500 -clock clk [get_ports {port_gnt_o}]
set_output_delay 100 -clock clk [delete_from_list [all_outputs] [get_ports {port_gnt_o}]]
