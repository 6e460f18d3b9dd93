# Layout constraints of nj_fpss (ASAP7, units ps): the 500 MHz cluster clock on clk_i and on
# clk_fpu_i (the FPU's gated branch of the same clock; the gate is in the core complex).
# Budgets (integration guide, partition budgets): delays from the clock root; the sender's
# output delay plus the receiver's input delay of a signal between partitions is at least
# the period, less 100 for the core complex's own logic where a signal passes through it.
# Every port not named below is a register output of its sender: in at 500, out by 500
# (output delay 1500).
#   offload_valid_i, sync_ready_i: core registers gated by the core clock enable in the
#   core complex, in at 600;
#   tcdm_req_o: through the data-port mux of the core complex, out by 400 (output delay
#   1600); tcdm_gnt_i: the crossbar's grant (out by 1500) through the mux, in at 1600;
#   tcdm_rsp_i: the crossbar's response mux (out by 1700) through the mux's routing, in at
#   1800 into the FP LSU's response register;
#   strm_rd_pop_o: the issue stage's operand pop, out by 700; the stream unit's FIFO and
#   address generator take it at 700;
#   strm_wr_reserve_o: the hazard stage's write-element reservation, out by 900;
#   strm_wr_push_o, strm_wr_data_o: the FPU's result registers through this layout's
#   buffers and wires (the FPU is a block macro here and uses its own 500 up to its pins,
#   where its model puts them at about 450), out by 600; the stream unit takes them into
#   its FIFO at 600.
set clk_period 2000
create_clock -name clk -period $clk_period [get_ports {clk_i clk_fpu_i}]
set_input_delay -max 500 -clock clk [delete_from_list [all_inputs] [get_ports {clk_i clk_fpu_i}]]
set_output_delay -max 1500 -clock clk [all_outputs]
set_input_delay -max 600 -clock clk [get_ports {offload_valid_i sync_ready_i}]
set_output_delay -max 1600 -clock clk [get_ports {tcdm_req_valid_o tcdm_req_o*}]
set_input_delay -max 1600 -clock clk [get_ports {tcdm_gnt_i}]
set_input_delay -max 1800 -clock clk [get_ports {tcdm_rsp_i*}]
set_output_delay -max 1300 -clock clk [get_ports {strm_rd_pop_o*}]
set_output_delay -max 1100 -clock clk [get_ports {strm_wr_reserve_o*}]
set_output_delay -max 1400 -clock clk [get_ports {strm_wr_push_o* strm_wr_data_o*}]
# Hold (integration guide, partition budgets, hold budgets): a register output changes no
# earlier than hold_early after its partition's clock pin at the fast corner, so every input
# has that minimum input delay and every output the minimum output delay -hold_early (it
# may change no earlier than that); the maximum delays above are the setup budgets.
set hold_early 100
set_input_delay -min $hold_early -clock clk \
  [delete_from_list [all_inputs] [get_ports {clk_i clk_fpu_i}]]
set_output_delay -min [expr {-$hold_early}] -clock clk [all_outputs]
