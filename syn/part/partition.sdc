# Timing of one cluster partition at the ASAP7 slow corner (units ps): the 500 MHz cluster
# clock, and the 400 MHz SoC clock where the partition has a SoC side (soc_clk_i).
#
# Port budgets: every signal between units leaves a register (interfaces chapter), so an
# input arrives 30 % into the cycle and an output must be stable 30 % before its end,
# leaving the partition 40 % of the cycle across its boundary.
set clk_period     2000
set soc_clk_period 2500
set io_delay_frac  0.3

# The cluster clock: clk_i, and in nj_dma also its block clock ports (the same clock, one
# port per layout block, each wired only to that block's clock pin) and clk_evt_i (only its
# event registers).
create_clock -name clk -period $clk_period \
  [get_ports -quiet {clk_i clk_front_i clk_cdc_i clk_tcdm_i clk_realign_i clk_evt_i}]
set clocked_inputs [all_inputs -no_clocks]
set resets [get_ports -quiet {rst_ni blk_rst_ni init_rst_ni sys_rst_ni}]

# The resets are asynchronous at every flop and leave reset synchronizers; their trees are
# built after placement, so synthesis does not time them.
if {[llength $resets]} {
  set_false_path -from $resets
}

if {[llength [get_ports -quiet soc_clk_i]]} {
  create_clock -name soc_clk -period $soc_clk_period [get_ports soc_clk_i]
  set soc_resets [get_ports -quiet {soc_rst_ni soc_sys_rst_ni}]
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
# Synchronizer chains (integration guide, synchronizers): every stage of an nj_tech_sync
# chain (its flops are named <chain>/sync_q[<stage>]; synthesis keeps the chain as a module
# of its own, the layout marks its inner nets dont_touch) reaches the next stage within sync_stage_max,
# so that at least 1800 of the 2000 cluster period (2300 of the 2500 SoC period) are left for
# a metastable stage to resolve before the next one samples it, and the flops of a chain
# stay next to each other (a long wire or a buffer shows as delay).
set sync_stage_max 200
set sync_stages [dict create]
foreach cell [get_cells -quiet -hierarchical *sync_q*] {
  if {[regexp {^(.*)sync_q\\?\[([0-9]+)\\?\]} [get_full_name $cell] -> chain stage]} {
    dict lappend sync_stages $chain [list $stage $cell]
  }
}
set sync_from {}
set sync_to {}
dict for {chain stages} $sync_stages {
  set stages [lsort -integer -index 0 $stages]
  foreach from [lrange $stages 0 end-1] to [lrange $stages 1 end] {
    lappend sync_from [lindex $from 1]
    lappend sync_to [lindex $to 1]
  }
}
if {[llength $sync_from]} {
  set_max_delay $sync_stage_max -from $sync_from -to $sync_to
}
