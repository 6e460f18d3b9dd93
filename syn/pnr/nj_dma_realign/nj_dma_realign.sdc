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
#   The ready chain of nj_dma at sensor_node (its flat screen, 250 ps on every register):
#   each receiver is in at its sender's budget plus the parent's part there and at least
#   50 ps for the parent's wires between the macros, rounded up; each block's side is its
#   own part there and at least 100 ps for its layout's buffers and wires.
#   out_ready_i: the destination ready, combinational in nj_dma from the CDC bridge's
#   w_ready_o (out by 500) through the write engine's W path and the destination select
#   (the parent's part 209 ps, arrival 675 ps); in at 800.
set_input_delay -max 800 -clock clk [get_ports {out_ready_i}]
#   axi_valid_i: the read engine's beat valid, the CDC bridge's r_valid_o (out by 500) and an
#   AND-OR with the read engine's command head register (the parent's part 73 ps, 45 ps with
#   the head register); in at 600.
set_input_delay -max 600 -clock clk [get_ports {axi_valid_i}]
#   row_ready_o, axi_ready_o, tcdm_ready_o: combinational from out_ready_i through the row
#   and beat flow control (295 ps in the screen), out by 1200: into nj_dma's row FIFO, through
#   the read engine's AND to the bridge's r_ready_i (in at 1350) and straight to the TCDM
#   lanes' src_ready_i (in at 1250).
set_output_delay -max 800 -clock clk [get_ports {row_ready_o axi_ready_o tcdm_ready_o}]
# Hold (integration guide, partition budgets, hold budgets): a register output changes no
# earlier than hold_early after its partition's clock pin at the fast corner, so every input
# has that minimum input delay and every output the minimum output delay -hold_early (it
# may change no earlier than that); the maximum delays above are the setup budgets.
set hold_early 100
set_input_delay -min $hold_early -clock clk [delete_from_list [all_inputs] [get_ports clk_i]]
set_output_delay -min [expr {-$hold_early}] -clock clk [all_outputs]
