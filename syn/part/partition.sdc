# Timing of one cluster partition at the 500 MHz cluster clock (ASAP7, units ps).
#
# Port budgets: every signal between units leaves a register (interfaces chapter), so an
# input arrives 30 % into the cycle and an output must be stable 30 % before its end,
# leaving the partition 40 % of the cycle across its boundary. The TCDM grant is the
# documented exception: it arrives late in the master's cycle and only pops a request
# queue.
set clk_period    2000
set io_delay_frac 0.3

create_clock -name clk -period $clk_period [get_ports clk_i]

# The reset is asynchronous at every flop and leaves a reset synchronizer; its tree is
# built after placement, so synthesis does not time it.
set_false_path -from [get_ports rst_ni]

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports {rst_ni}]]
set_input_delay  [expr $clk_period * $io_delay_frac] -clock clk $data_inputs
set_output_delay [expr $clk_period * $io_delay_frac] -clock clk [all_outputs]
