# nj_core stand-alone timing constraints (ASAP7, units ps): the 500 MHz cluster clock and a
# delay of 30 % of the period on every port (ports of neighbouring units inside the core
# complex; the TCDM grant and the L0 hit arrive late in their cycle and only pop queues or
# load the fetch/decode register).
set clk_period    2000
set io_delay_frac 0.3

create_clock -name clk -period $clk_period [get_ports clk_i]

# The reset is asynchronous at the flops and synchronized outside the core.
set_false_path -from [get_ports rst_ni]

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_ni]]
set_input_delay  [expr $clk_period * $io_delay_frac] -clock clk $data_inputs
set_output_delay [expr $clk_period * $io_delay_frac] -clock clk [all_outputs]
