# Layout constraints of nj_dma (ASAP7, units ps): the 500 MHz cluster clock and the 400 MHz SoC
# clock. Budgets (integration guide, partition budgets): delays from the clock root; the sender's
# output delay plus the receiver's input delay of a signal between partitions is at least the
# period. Every port not named below is a register output of its sender: in at 500, out by 500
# (output delay 1500).
#   tcdm_gnt_i: the crossbar's arbitration, in at 1500 (the request queue pops within 500);
#   tcdm_rsp_i: the crossbar's response mux, in at 1700 into the response input register.
set clk_period 2000
create_clock -name clk -period $clk_period [get_ports clk_i]
# Clock advance (integration guide, partitions with block macros): the blocks' budgets are
# those of their own layouts, relative to their clock pins, and this layout's tree reaches
# those pins 474 to 523 ps after clk_i (first layout). The cluster's clock tree therefore
# delivers clk_i here clk_advance ps ahead of the other partitions' clock pins, and every
# cluster-clock port delay below is the budget class's delay from the cluster's root moved
# by it: an output due by 500 has an output delay of 1500 - clk_advance, an input in at
# 500 an input delay of 500 + clk_advance. (The flow's SDC writer keeps no
# -source_latency_included, so the advance is not a source latency on clk.) The crossings
# to soc_clk keep their bounds.
# The first layout's tree gave 550. The fourth layout (18 um halos, 34 %) reaches the block
# pins at 227 to 290 ps, so 550 left the TCDM lanes' grant and response inputs 80.2 ps short;
# the outputs the blocks drive need at least about 310 ps and those inputs allow at most
# about 470 (integration guide): 400, with which the fifth layout closes.
set clk_advance 400
# SoC-side ports (soc_*, dmi_*, qactive_o) are the cluster's own AXI, DMI and Q-channel
# pins: 30 % of the 2500 SoC period on each side (750), as in the cluster's SDC. Crossings:
# the gray pointers and the CDC FIFO storage read by the other domain (also on the way to a
# SoC-side output) are bounded by one period of the faster clock in both directions
# (integration guide, timing exceptions); no false path.
set soc_clk_period 2500
create_clock -name soc_clk -period $soc_clk_period [get_ports soc_clk_i]
set soc_in [delete_from_list [get_ports -quiet {soc_*_i soc_rst_ni dmi_*_i}] \
              [get_ports soc_clk_i]]
set soc_out [get_ports -quiet {soc_*_o dmi_*_o qactive_o}]
set_input_delay -max 750 -clock soc_clk $soc_in
set_output_delay -max 750 -clock soc_clk $soc_out
set_max_delay $clk_period -from [get_clocks soc_clk] -to [get_clocks clk]
set_max_delay $clk_period -from [get_clocks clk] -to [get_clocks soc_clk]
set clk_in [delete_from_list [all_inputs] [concat [get_ports {clk_i soc_clk_i}] $soc_in]]
set_input_delay -max [expr {500 + $clk_advance}] -clock clk $clk_in
set_output_delay -max [expr {1500 - $clk_advance}] -clock clk \
  [delete_from_list [all_outputs] $soc_out]
set_input_delay -max [expr {1500 + $clk_advance}] -clock clk [get_ports {tcdm_gnt_i*}]
set_input_delay -max [expr {1700 + $clk_advance}] -clock clk [get_ports {tcdm_rsp_i*}]
# Hold (integration guide, partition budgets, hold budgets): a register output changes no
# earlier than hold_early after its partition's clock pin at the fast corner (here: after
# its block's clock pin, which this layout's tree reaches at least clk_tree_min after clk_i
# at the fast corner, the TCDM lanes' pins in the fourth layout). In this partition's own
# clock time the other partitions' outputs change from hold_early + clk_advance, so every
# cluster-clock input has that minimum input delay but tcdm_gnt_i, the crossbar's
# arbitration of this partition's own lane requests among the others (from hold_early +
# clk_tree_min); every cluster-clock output may change from hold_early + clk_tree_min,
# where its receivers take it (their dma_early, hold_early - clk_advance + clk_tree_min in
# the cluster's time). The maximum delays above are the setup budgets.
#   SoC-side ports (cluster pins, the cluster's SDC): the SoC's registers change no earlier
#   than soc_clk_i's edge at the pin and need no hold after it, minimum delays 0.
set hold_early 100
set clk_tree_min 163
set_input_delay -min 0 -clock soc_clk $soc_in
#   The SoC-side reset (soc_rst_ni) leaves the cluster's SoC-domain reset synchronizer, a
#   register: hold_early, as a register output.
set_input_delay -min $hold_early -clock soc_clk [get_ports {soc_rst_ni}]
set_output_delay -min 0 -clock soc_clk $soc_out
set_input_delay -min [expr {$hold_early + $clk_advance}] -clock clk $clk_in
set_input_delay -min [expr {$hold_early + $clk_tree_min}] -clock clk [get_ports {tcdm_gnt_i*}]
set_output_delay -min [expr {-($hold_early + $clk_tree_min)}] -clock clk \
  [delete_from_list [all_outputs] $soc_out]
