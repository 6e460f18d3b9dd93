# Timing of the TCDM synthesis wrapper at the cluster clock (500 MHz, ASAP7 units: ps).
current_design nj_tcdm_syn_top

set clk_period 2000
create_clock -name clk -period $clk_period [get_ports clk_i]

# Requests and the other banks' hold and response leave registers (clock to output).
set_input_delay 100 -clock clk [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
# The other banks' s2 response arrives after their SRAM output register and correction.
set_input_delay 900 -clock clk [get_ports {ext_bank_rsp_i*}]
# The grant pops the master's request queue: leave the master 500 ps of its cycle.
set_output_delay 500 -clock clk [get_ports {port_gnt_o*}]
# Responses and the other banks' requests go straight into registers.
set_output_delay 100 -clock clk [delete_from_list [all_outputs] [get_ports {port_gnt_o*}]]
# The reset is asynchronous; its tree is built after placement.
set_false_path -from [get_ports rst_ni]
