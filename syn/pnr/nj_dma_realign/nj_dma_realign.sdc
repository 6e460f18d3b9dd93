# Layout constraints of nj_dma_realign (ASAP7, units ps): the 500 MHz cluster clock. Budgets
# (integration guide, partition budgets): delays from the clock root; the sender's output
# delay plus the receiver's input delay of a signal between partitions is at least the
# period. Every port not named below is a register output of its sender: in at 500, out by
# 500 (output delay 1500). Ports to the rest of nj_dma are timed again, through this block's
# abstract, in the nj_dma layout.
set clk_period 2000
create_clock -name clk -period $clk_period [get_ports clk_i]
set_input_delay -max 500 -clock clk [delete_from_list [all_inputs] [get_ports clk_i]]
set_output_delay -max 1500 -clock clk [all_outputs]
#   The ready chain of nj_dma at sensor_node, split with the parts from a flat screen of
#   nj_dma (250 ps on every register): each receiver is in at its sender's budget plus the
#   parent's part there and at least 50 ps for the parent's wires between the macros,
#   rounded up; each block's side is its own part there and at least 100 ps for its
#   layout's buffers and wires.
#   out_ready_i: the destination ready, nj_dma's destination select of the TCDM lanes'
#   dst_ready_o register (TCDM destination, out by 500) or the ready flop of nj_dma's
#   register slice u_awr_slice between this block and the write engine (AXI destination; a
#   register of the parent, on its clock tree 202 to 396 ps after the root at WC); in at 800.
set_input_delay -max 800 -clock clk [get_ports {out_ready_i}]
#   axi_valid_i: the valid flop of nj_dma's register slice (u_ard_slice) between the read
#   engine and this block, a register of the parent; in at 600.
set_input_delay -max 600 -clock clk [get_ports {axi_valid_i}]
#   row_ready_o, axi_ready_o, tcdm_ready_o: combinational from out_ready_i through the row
#   and beat flow control (295 ps in the screen), out by 1200: into nj_dma's realignment row
#   FIFO, into nj_dma's register slice u_ard_slice (the chain ends there: the bridge's
#   r_ready_i leaves the slice's ready flop and the read engine's AND) and straight to the
#   TCDM lanes' src_ready_i (in at 1250).
set_output_delay -max 800 -clock clk [get_ports {row_ready_o axi_ready_o tcdm_ready_o}]
# Hold (integration guide, partition budgets, hold budgets): a register output changes no
# earlier than hold_early after its partition's clock pin at the fast corner, so every input
# has that minimum input delay and every output the minimum output delay -hold_early (it
# may change no earlier than that); the maximum delays above are the setup budgets.
set hold_early 100
set_input_delay -min $hold_early -clock clk [delete_from_list [all_inputs] [get_ports clk_i]]
set_output_delay -min [expr {-$hold_early}] -clock clk [all_outputs]
