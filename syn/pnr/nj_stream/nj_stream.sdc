# Layout constraints of nj_stream (ASAP7, units ps): the 500 MHz cluster clock (the stream
# clock is a gated branch of it; the gate is in the core complex). Budgets (integration
# guide, partition budgets): delays from the clock root; the sender's output delay plus the
# receiver's input delay of a signal between partitions is at least the period, less 100
# for the core complex's own logic where a signal passes through it. Every port not named
# below is a register output of its sender: in at 500, out by 500 (output delay 1500).
#   tcdm_req_valid_o, tcdm_req_o, lend_req_*: through the stream port mux of the core
#   complex (one select level), out by 400 (output delay 1600);
#   tcdm_gnt_i, lend_gnt_i: the crossbar's grant (out by 1500) through the port mux, in at
#   1600; tcdm_rsp_i, lend_rsp_i: the crossbar's response mux (out by 1700) through the
#   port mux, in at 1800;
#   scfg_valid_i, scfg_req_i: the core's configuration request through the stream index
#   decode of the core complex, in at 600; lend_ok_i: the port mux's lend state, in at 600;
#   rd_pop_i: the FP subsystem's operand pop (out by 700), in at 700; wr_reserve_i: its
#   write-element reservation (out by 900), in at 900; wr_push_i, wr_data_i: the FPU's
#   result registers through the FP subsystem's layout (out by 600), in at 600.
set clk_period 2000
create_clock -name clk -period $clk_period [get_ports clk_i]
set_input_delay -max 500 -clock clk [delete_from_list [all_inputs] [get_ports clk_i]]
set_output_delay -max 1500 -clock clk [all_outputs]
set_output_delay -max 1600 -clock clk [get_ports {tcdm_req_valid_o tcdm_req_o* lend_req_*}]
set_input_delay -max 1600 -clock clk [get_ports {tcdm_gnt_i lend_gnt_i}]
set_input_delay -max 1800 -clock clk [get_ports {tcdm_rsp_i* lend_rsp_i*}]
set_input_delay -max 600 -clock clk [get_ports {scfg_valid_i scfg_req_i* lend_ok_i}]
set_input_delay -max 700 -clock clk [get_ports {rd_pop_i}]
set_input_delay -max 900 -clock clk [get_ports {wr_reserve_i}]
set_input_delay -max 600 -clock clk [get_ports {wr_push_i wr_data_i*}]
# hart_idx_i is the core complex's hart index, a constant tied at the cluster level (the
# requester field of every TCDM request); it never changes while the cluster runs.
set_false_path -from [get_ports {hart_idx_i*}]
# Hold (integration guide, partition budgets, hold budgets): a register output changes no
# earlier than hold_early after its partition's clock pin at the fast corner, so every input
# has that minimum input delay and every output the minimum output delay -hold_early (it
# may change no earlier than that); the maximum delays above are the setup budgets.
set hold_early 100
set_input_delay -min $hold_early -clock clk [delete_from_list [all_inputs] [get_ports clk_i]]
set_output_delay -min [expr {-$hold_early}] -clock clk [all_outputs]
