# Layout constraints of nj_dma_cdc_bridge (ASAP7, units ps): the 500 MHz cluster clock and
# the 400 MHz SoC clock. Budgets (integration guide, partition budgets): delays from the
# clock root; the sender's output delay plus the receiver's input delay of a signal between
# partitions is at least the period. Every port not named below is a register output of its
# sender: in at 500, out by 500 (output delay 1500). Ports to the rest of nj_dma are timed
# again, through this block's abstract, in the nj_dma layout.
set clk_period 2000
create_clock -name clk -period $clk_period [get_ports clk_i]
# SoC-side ports (soc_*) are the cluster's own AXI manager pins, nj_dma's ports through
# nothing but its wire (inputs; it buffers its outputs only) or its wire and output port
# buffer: 30 % of the 2500 SoC period on each side (750) at nj_dma's ports, as in the
# cluster's SDC. This block's SoC clock pin is at the clock root (nj_dma's soc_clk_i has
# this pin as its only sink), so this block's budget plus nj_dma's part is nj_dma's
# (integration guide, budgets through a block macro), 50 ps of it for nj_dma: input and
# output delays 750 + 50 = 800 here. Crossings: the gray pointers and the CDC FIFO storage
# read by the other domain (also on the way to a SoC-side output) are bounded by one period
# of the faster clock in both directions (integration guide, timing exceptions); no false
# path.
set soc_clk_period 2500
create_clock -name soc_clk -period $soc_clk_period [get_ports soc_clk_i]
set soc_in [delete_from_list [get_ports -quiet {soc_*_i soc_rst_ni dmi_*_i}] \
              [get_ports soc_clk_i]]
set soc_out [get_ports -quiet {soc_*_o dmi_*_o qactive_o}]
set_input_delay -max 800 -clock soc_clk $soc_in
set_output_delay -max 800 -clock soc_clk $soc_out
set_max_delay $clk_period -from [get_clocks soc_clk] -to [get_clocks clk]
set_max_delay $clk_period -from [get_clocks clk] -to [get_clocks soc_clk]
set clk_in [delete_from_list [all_inputs] [concat [get_ports {clk_i soc_clk_i}] $soc_in]]
set_input_delay -max 500 -clock clk $clk_in
set_output_delay -max 1500 -clock clk [delete_from_list [all_outputs] $soc_out]
#   r_ready_i: the read engine's ready, in nj_dma the ready flop of its register slice
#   (u_ard_slice, between the read engine and the realignment) and one AND with the read
#   engine's command head registers; in at 1350, the ready chain's budget at this pin
#   (integration guide, partition budgets; the bridge's own part to its R head register
#   475 ps in a flat screen of nj_dma at sensor_node, 250 ps on every register), more than
#   the slice's flop and the AND take.
set_input_delay -max 1350 -clock clk [get_ports {r_ready_i}]
# Hold (integration guide, partition budgets, hold budgets): a register output changes no
# earlier than hold_early after its partition's clock pin at the fast corner, so every input
# has that minimum input delay and every output the minimum output delay -hold_early (it
# may change no earlier than that); the maximum delays above are the setup budgets.
set hold_early 100
#   SoC-side ports (cluster pins, the cluster's SDC): the SoC's registers change no earlier
#   than soc_clk_i's edge at the pin and need no hold after it, minimum delays 0.
set_input_delay -min 0 -clock soc_clk $soc_in
#   The SoC-side reset (soc_rst_ni) leaves the cluster's SoC-domain reset synchronizer, a
#   register: hold_early, as a register output.
set_input_delay -min $hold_early -clock soc_clk [get_ports {soc_rst_ni}]
set_output_delay -min 0 -clock soc_clk $soc_out
set_input_delay -min $hold_early -clock clk $clk_in
set_output_delay -min [expr {-$hold_early}] -clock clk [delete_from_list [all_outputs] $soc_out]
# Synchronizer chains (integration guide, synchronizers): every stage of an nj_tech_sync
# chain (its flops are named <chain>/sync_q[<stage>]; synthesis keeps the chain as a module
# of its own, the layout marks its inner nets dont_touch) reaches the next stage within
# sync_stage_max, so that at least 1800 of the 2000 cluster period (2300 of the 2500 SoC
# period) are left for a metastable stage to resolve before the next one samples it, and
# the flops of a chain stay next to each other (a long wire or a buffer shows as delay).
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
