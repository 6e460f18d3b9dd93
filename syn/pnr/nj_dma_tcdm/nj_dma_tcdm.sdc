# Layout constraints of nj_dma_tcdm (ASAP7, units ps): the 500 MHz cluster clock. Budgets
# (integration guide, partition budgets): delays from the clock root; the sender's output
# delay plus the receiver's input delay of a signal between partitions is at least the
# period. Every port not named below is a register output of its sender: in at 500, out by
# 500 (output delay 1500). Ports to the rest of nj_dma are timed again, through this block's
# abstract, in the nj_dma layout.
set clk_period 2000
create_clock -name clk -period $clk_period [get_ports clk_i]
set_input_delay -max 500 -clock clk [delete_from_list [all_inputs] [get_ports clk_i]]
set_output_delay -max 1500 -clock clk [all_outputs]
#   The TCDM ports are nj_dma's own ports through nothing but its wire (inputs; it buffers
#   its outputs only) or its wire and output port buffer: this block's clock pin is at the
#   cluster's clock root (nj_dma's clk_tcdm_i, a net with this pin as its only sink), so
#   this block's budget plus nj_dma's part is nj_dma's port budget (integration guide,
#   budgets through a block macro), 50 ps of it for nj_dma (a block output reached nj_dma's
#   port about 30 ps after the block pin in its layouts).
#   tcdm_gnt_i: the crossbar's arbitration, in at 1500 at nj_dma's port, 1500 + 50 = 1550
#   here (the request slice pops within 450); tcdm_rsp_i: the crossbar's response mux, in
#   at 1700 there, 1750 here into the response FIFO; tcdm_req_valid_o, tcdm_req_o: request
#   registers, out by 500 at nj_dma's port, 500 - 50 = 450 here (output delay 1550).
set_input_delay -max 1550 -clock clk [get_ports {tcdm_gnt_i*}]
set_input_delay -max 1750 -clock clk [get_ports {tcdm_rsp_i*}]
set_output_delay -max 1550 -clock clk [get_ports {tcdm_req_valid_o* tcdm_req_o*}]
#   src_ready_i: the realignment's tcdm_ready_o (out by 1200, its SDC), direct; in at 1250
#   (flat screen of nj_dma at sensor_node, 250 ps on every register: arrival 882 ps; 50 ps
#   for the parent's wire between the macros).
set_input_delay -max 1250 -clock clk [get_ports {src_ready_i}]
#   dst_valid_i: the realignment's out_valid_o register (out by 500) and nj_dma's AND with
#   its out_to_tcdm_o (the same screen: the parent's part 31 ps, arrival 405 ps); in at 600.
set_input_delay -max 600 -clock clk [get_ports {dst_valid_i}]
#   err_o: combinational from src_ready_i through the response FIFO's pop (110 ps in the
#   same screen), out by 1500 into nj_dma's kill table (375 ps there).
set_output_delay -max 500 -clock clk [get_ports {err_o}]
# Hold (integration guide, partition budgets, hold budgets): a register output changes no
# earlier than hold_early after its partition's clock pin at the fast corner, so every input
# has that minimum input delay and every output the minimum output delay -hold_early (it
# may change no earlier than that); the maximum delays above are the setup budgets.
set hold_early 100
#   The blocks' budgets are from their own clock pins, which are at the cluster's clock
#   root like every partition's clock pin, so the crossbar's grant (combinational from the
#   registered requests of partitions clocked at the root) and the other blocks' outputs
#   are in from hold_early like any register output.
set_input_delay -min $hold_early -clock clk [delete_from_list [all_inputs] [get_ports clk_i]]
set_output_delay -min [expr {-$hold_early}] -clock clk [all_outputs]
