# Timing of one cluster partition at the ASAP7 slow corner (units ps): the 500 MHz cluster
# clock, and the 400 MHz SoC clock where the partition has a SoC side (soc_clk_i).
#
# Port budgets: every signal between units leaves a register (interfaces chapter), so an
# input arrives 30 % into the cycle and an output must be stable 30 % before its end,
# leaving the partition 40 % of the cycle across its boundary.
set clk_period     2000
set soc_clk_period 2500
set io_delay_frac  0.3

create_clock -name clk -period $clk_period [get_ports clk_i]
set clocked_inputs [all_inputs -no_clocks]
set resets [get_ports -quiet {rst_ni init_rst_ni}]

# The resets are asynchronous at every flop and leave reset synchronizers; their trees are
# built after placement, so synthesis does not time them.
if {[llength $resets]} {
  set_false_path -from $resets
}

if {[llength [get_ports -quiet soc_clk_i]]} {
  create_clock -name soc_clk -period $soc_clk_period [get_ports soc_clk_i]
  set soc_resets [get_ports -quiet soc_rst_ni]
  if {[llength $soc_resets]} {
    set_false_path -from $soc_resets
  }
  # Crossings: gray pointers and synchronizer inputs, bounded to the shorter period (the
  # bits of one gray pointer arrive within one period of either clock). The clocks are not
  # declared asynchronous, so these maximum delays are checked and reported (before
  # placement the clocks are ideal, so the bound is on the data path alone).
  set_max_delay $clk_period -from [get_clocks soc_clk] -to [get_clocks clk]
  set_max_delay $clk_period -from [get_clocks clk] -to [get_clocks soc_clk]
  # SoC-side ports (soc_* and the DMI): a fraction of the SoC period.
  set soc_in [get_ports -quiet {soc_*_i dmi_*_i}]
  set soc_in [delete_from_list $soc_in [get_ports -quiet {soc_clk_i soc_rst_ni}]]
  set soc_out [get_ports -quiet {soc_*_o dmi_*_o}]
  if {[llength $soc_in]} {
    set_input_delay [expr $soc_clk_period * $io_delay_frac] -clock soc_clk $soc_in
  }
  if {[llength $soc_out]} {
    set_output_delay [expr $soc_clk_period * $io_delay_frac] -clock soc_clk $soc_out
  }
  set clocked_inputs [delete_from_list $clocked_inputs [get_ports -quiet {soc_* dmi_*}]]
}

set clk_inputs [delete_from_list $clocked_inputs $resets]
set_input_delay  [expr $clk_period * $io_delay_frac] -clock clk $clk_inputs
set clk_outputs [all_outputs]
if {[llength [get_ports -quiet soc_clk_i]] && [llength $soc_out]} {
  set clk_outputs [delete_from_list $clk_outputs $soc_out]
}
set_output_delay [expr $clk_period * $io_delay_frac] -clock clk $clk_outputs
