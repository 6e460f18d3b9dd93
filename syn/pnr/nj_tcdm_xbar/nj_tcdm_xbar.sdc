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

set_input_delay -max 500 -clock clk [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max 1400 -clock clk [get_ports {bank_rsp_i*}]

set_output_delay -max 500 -clock clk [get_ports {port_gnt_o*}]
set_output_delay -max 600 -clock clk [get_ports {bank_req_valid_o* bank_req_o* bank_port_o*}]
set_output_delay -max 300 -clock clk [get_ports {port_rsp_o*}]
# Hold (integration guide, partition budgets, hold budgets): a register output changes no
# earlier than hold_early after its partition's clock pin at the fast corner, so every input
# has that minimum input delay and every output the minimum output delay -hold_early (it
# may change no earlier than that); the maximum delays above are the setup budgets.
set hold_early 100
set_input_delay -min $hold_early -clock clk [delete_from_list [all_inputs] [get_ports clk_i]]
set_output_delay -min [expr {-$hold_early}] -clock clk [all_outputs]
