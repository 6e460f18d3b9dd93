# Layout constraints of nj_dma_tcdm (ASAP7, units ps): the 500 MHz cluster clock. Budgets
# (integration guide, partition budgets): delays from the clock root; the sender's output
# delay plus the receiver's input delay of a signal between partitions is at least the
# period. Every port not named below is a register output of its sender: in at 500, out by
# 500 (output delay 1500). Ports to the rest of nj_dma are timed again, through this block's
# abstract, in the nj_dma layout.
set clk_period 2000
create_clock -name clk -period $clk_period [get_ports clk_i]
set_input_delay 500 -clock clk [delete_from_list [all_inputs] [get_ports clk_i]]
set_output_delay 1500 -clock clk [all_outputs]
#   tcdm_gnt_i: the crossbar's arbitration, in at 1500 (the request slice pops within 500);
#   tcdm_rsp_i: the crossbar's response mux, in at 1700 into the response FIFO.
set_input_delay 1500 -clock clk [get_ports {tcdm_gnt_i*}]
set_input_delay 1700 -clock clk [get_ports {tcdm_rsp_i*}]
#   src_ready_i: the realignment's tcdm_ready_o (out by 1200, its SDC), direct; in at 1250
#   (flat screen of nj_dma at sensor_node, 250 ps on every register: arrival 882 ps; 50 ps
#   for the parent's wire between the macros).
set_input_delay 1250 -clock clk [get_ports {src_ready_i}]
#   dst_valid_i: the realignment's out_valid_o register (out by 500) and nj_dma's AND with
#   its out_to_tcdm_o (the same screen: the parent's part 31 ps, arrival 405 ps); in at 600.
set_input_delay 600 -clock clk [get_ports {dst_valid_i}]
#   err_o: combinational from src_ready_i through the response FIFO's pop (110 ps in the
#   same screen), out by 1500 into nj_dma's kill table (375 ps there).
set_output_delay 500 -clock clk [get_ports {err_o}]
