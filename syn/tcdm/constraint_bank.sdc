# Timing of one TCDM bank at the cluster clock (500 MHz, ASAP7 units: ps), with the
# crossbar's share of each cycle as port delays (TCDM chapter, Timing).
current_design nj_tcdm_bank

set clk_period 2000
create_clock -name clk -period $clk_period [get_ports clk_i]

# Control-block and nj_tcdm_ctrl inputs leave registers.
set_input_delay 100 -clock clk [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
# The granted request arrives after the crossbar's arbitration and request mux.
set_input_delay 1100 -clock clk [get_ports {req_valid_i req_i* req_src_i*}]
# The reservation clears of all banks are ORed in nj_tcdm within the same cycle.
set_input_delay 400 -clock clk [get_ports {res_clear_i*}]
# The s2 response still crosses the crossbar's response mux into the master's register.
set_output_delay 500 -clock clk [get_ports {rsp_o*}]
# The hold feeds every arbiter's request matrix; the reservation clears the OR.
set_output_delay 1000 -clock clk [get_ports {busy_o}]
set_output_delay 400 -clock clk [get_ports {res_clear_o*}]
set_output_delay 100 -clock clk [delete_from_list [all_outputs] \
    [get_ports {rsp_o* busy_o res_clear_o*}]]
# The reset is asynchronous; its tree is built after placement.
set_false_path -from [get_ports rst_ni]
