# Layout constraints of nj_dma_front (ASAP7, units ps): the 500 MHz cluster clock. Budgets
# (integration guide, partition budgets): delays from the clock root; the sender's output
# delay plus the receiver's input delay of a signal between partitions is at least the
# period. Every port not named below is a register output of its sender: in at 500, out by
# 500 (output delay 1500). Ports to the rest of nj_dma are timed again, through this block's
# abstract, in the nj_dma layout.
set clk_period 2000
create_clock -name clk -period $clk_period [get_ports clk_i]
set_input_delay -max 500 -clock clk [delete_from_list [all_inputs] [get_ports clk_i]]
set_output_delay -max 1500 -clock clk [all_outputs]
#   Ports that are nj_dma's own ports through nothing but its wire (inputs; it buffers its
#   outputs only) or its wire and output port buffer: this block's clock pin is at the
#   cluster's clock root (nj_dma's clk_front_i, a net with this pin as its only sink), so
#   this block's budget plus nj_dma's part is nj_dma's port budget (integration guide,
#   budgets through a block macro), 50 ps of it for nj_dma (a block output reached nj_dma's
#   port about 30 ps after the block pin in its layouts: 530 ps after the pin against its
#   500): the host and peripheral requests and launch_stop_i in at 500 + 50 = 550; the
#   host and peripheral responses, the peripheral readies, idle_o, busy_o (nj_dma's
#   evt_busy_o) and hart_irq_o out by 500 - 50 = 450 (output delay 1550).
set_input_delay -max 550 -clock clk \
  [get_ports {axi_req_i* periph_req_valid_i* periph_req_i* launch_stop_i}]
set_output_delay -max 1550 -clock clk \
  [get_ports {axi_rsp_o* periph_req_ready_o* periph_rsp_o* idle_o busy_o hart_irq_o*}]
# Hold (integration guide, partition budgets, hold budgets): a register output changes no
# earlier than hold_early after its partition's clock pin at the fast corner, so every input
# has that minimum input delay and every output the minimum output delay -hold_early (it
# may change no earlier than that); the maximum delays above are the setup budgets.
set hold_early 100
set_input_delay -min $hold_early -clock clk [delete_from_list [all_inputs] [get_ports clk_i]]
set_output_delay -min [expr {-$hold_early}] -clock clk [all_outputs]
