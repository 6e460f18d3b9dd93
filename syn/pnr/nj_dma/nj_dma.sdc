# Layout constraints of nj_dma (ASAP7, units ps): the 500 MHz cluster clock on clk_i (this
# layout's own registers), on clk_front_i, clk_cdc_i, clk_tcdm_i and clk_realign_i (the same
# clock, each port a net whose only sink is one block macro's clock pin, so the blocks' pins
# sit at the clock root) and on clk_evt_i (the same clock, only the event registers, the
# parent's own outputs, so they too are clocked near the root), and the 400 MHz SoC clock.
# Budgets (integration guide, partition budgets): delays from the clock root; the sender's
# output delay plus the receiver's input delay of a signal between partitions is at least
# the period. Every port not named below is a register output of its sender: in at 500,
# out by 500 (output delay 1500); so are the resets rst_ni and blk_rst_ni (the same reset
# synchronizer's output, one port for this layout's registers and one for the blocks).
#   tcdm_gnt_i: the crossbar's arbitration, in at 1500 (the request queue pops within 500);
#   tcdm_rsp_i: the crossbar's response mux, in at 1700 into the response input register.
# Ports that reach a block pin through nothing but this layout's wire and port buffer
# (integration guide, budgets through a block macro): the block's SDC leaves 50 ps of the
# budget here for them (inputs: the front end's axi_req_i, periph_req_*_i, launch_stop_i
# and the lanes' tcdm_gnt_i, tcdm_rsp_i in at 550, 1550 and 1750 at the block pin;
# outputs: the front end's axi_rsp_o, periph_req_ready_o, periph_rsp_o, idle_o,
# hart_irq_o, evt_busy_o and the lanes' tcdm_req_valid_o, tcdm_req_o out by 450 at the
# block pin; the CDC bridge's SoC-side ports 50 inside the 750 below).
set clk_period 2000
set clk_ports [get_ports {clk_i clk_front_i clk_cdc_i clk_tcdm_i clk_realign_i clk_evt_i}]
create_clock -name clk -period $clk_period $clk_ports
# SoC-side ports (soc_*, dmi_*, qactive_o) are the cluster's own AXI, DMI and Q-channel
# pins: 30 % of the 2500 SoC period on each side (750), as in the cluster's SDC. Crossings:
# the gray pointers and the CDC FIFO storage read by the other domain (also on the way to a
# SoC-side output) are bounded by one period of the faster clock in both directions
# (integration guide, timing exceptions); no false path. soc_clk_i drives only the CDC
# bridge's SoC clock pin.
set soc_clk_period 2500
create_clock -name soc_clk -period $soc_clk_period [get_ports soc_clk_i]
set soc_in [delete_from_list [get_ports -quiet {soc_*_i soc_rst_ni dmi_*_i}] \
              [get_ports soc_clk_i]]
set soc_out [get_ports -quiet {soc_*_o dmi_*_o qactive_o}]
set_input_delay -max 750 -clock soc_clk $soc_in
set_output_delay -max 750 -clock soc_clk $soc_out
set_max_delay $clk_period -from [get_clocks soc_clk] -to [get_clocks clk]
set_max_delay $clk_period -from [get_clocks clk] -to [get_clocks soc_clk]
set clk_in [delete_from_list [all_inputs] [concat $clk_ports [get_ports soc_clk_i] $soc_in]]
set clk_out [delete_from_list [all_outputs] $soc_out]
set_input_delay -max 500 -clock clk $clk_in
set_output_delay -max 1500 -clock clk $clk_out
set_input_delay -max 1500 -clock clk [get_ports {tcdm_gnt_i*}]
set_input_delay -max 1700 -clock clk [get_ports {tcdm_rsp_i*}]
# Hold (integration guide, partition budgets, hold budgets): a register output changes no
# earlier than hold_early after its partition's clock pin at the fast corner, so every input
# has that minimum input delay (tcdm_gnt_i too: the crossbar's grants are combinational from
# the registered requests of partitions all clocked at the root) and every output the
# minimum output delay -hold_early (it may change no earlier than that); the maximum delays
# above are the setup budgets.
#   SoC-side ports (cluster pins, the cluster's SDC): the SoC's registers change no earlier
#   than soc_clk_i's edge at the pin and need no hold after it, minimum delays 0.
set hold_early 100
set_input_delay -min 0 -clock soc_clk $soc_in
#   The SoC-side reset (soc_rst_ni) leaves the cluster's SoC-domain reset synchronizer, a
#   register: hold_early, as a register output.
set_input_delay -min $hold_early -clock soc_clk [get_ports {soc_rst_ni}]
set_output_delay -min 0 -clock soc_clk $soc_out
set_input_delay -min $hold_early -clock clk $clk_in
set_output_delay -min [expr {-$hold_early}] -clock clk $clk_out
