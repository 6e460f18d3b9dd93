# Layout constraints of the TCDM crossbar (ASAP7, units ps), 500 MHz cluster clock. Budgets
# (integration guide, partition budgets): for a signal between two partitions, the sender's
# output delay plus the receiver's input delay is at least the period; delays are from the
# clock root, so a partition's budget includes its own clock insertion delay.
#   masters' requests, hold_i and the banks' busy leave registers: in at 500;
#   port_gnt_o (arbitration) leaves by 1500: the master's request queue pops within 500;
#   bank_req_valid_o, bank_req_o, bank_port_o leave by 1400 into the bank input register;
#   bank_rsp_i (SRAM output and correction) arrives at 1400; port_rsp_o leaves by 1700
#   into the master's input register.
set clk_period 2000
create_clock -name clk -period $clk_period [get_ports clk_i]

set_input_delay 500 -clock clk [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay 1400 -clock clk [get_ports {bank_rsp_i*}]

set_output_delay 500 -clock clk [get_ports {port_gnt_o*}]
set_output_delay 600 -clock clk [get_ports {bank_req_valid_o* bank_req_o* bank_port_o*}]
set_output_delay 300 -clock clk [get_ports {port_rsp_o*}]
