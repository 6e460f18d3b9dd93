# Timing of the L1 instruction cache at the cluster clock (500 MHz, ASAP7 units: ps).
current_design nj_l1_icache

set clk_period 2000
create_clock -name clk -period $clk_period [get_ports clk_i]

# L0 requests and flush levels leave the L0's registers; AXI responses leave the
# interconnect's registers: clock to output plus wire.
set_input_delay 150 -clock clk [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
# The ready (arbiter grant) loads the L0's request register and steers its entry state:
# leave the L0 600 ps of its cycle.
set_output_delay 600 -clock clk [get_ports {l0_req_ready_o*}]
# Responses, flush acks and AXI outputs leave registers; the L0 compares the response
# address before writing its entry.
set_output_delay 400 -clock clk [delete_from_list [all_outputs] [get_ports {l0_req_ready_o*}]]
# The reset is asynchronous; its tree is built after placement.
set_false_path -from [get_ports rst_ni]
