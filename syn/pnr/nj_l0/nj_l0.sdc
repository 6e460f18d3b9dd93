# Layout constraints of nj_l0 (ASAP7, units ps): the 500 MHz cluster clock. Budgets
# (integration guide, partition budgets): delays from the clock root; the sender's output
# delay plus the receiver's input delay of a signal between partitions is at least the
# period. Every port not named below is a register output of its sender: in at 500, out by
# 500 (output delay 1500).
#   fetch_rsp_o: the same-cycle hit answer to the core's fetch stage (interfaces chapter,
#   instruction fetch), from the core's PC register (fetch_req_i, in at 500) through the
#   line lookup and select, and from the L1 response (in at 500) forwarded to a waiting
#   fetch: out by 1200; the core takes it at 1200 into its fetch/decode register;
#   l1_req_ready_i: the L1 lookup arbiter's grant, in at 1400 (its output delay 600).
set clk_period 2000
create_clock -name clk -period $clk_period [get_ports clk_i]
set_input_delay -max 500 -clock clk [delete_from_list [all_inputs] [get_ports clk_i]]
set_output_delay -max 1500 -clock clk [all_outputs]
set_output_delay -max 800 -clock clk [get_ports {fetch_rsp_o*}]
set_input_delay -max 1400 -clock clk [get_ports {l1_req_ready_i}]
# Hold (integration guide, partition budgets, hold budgets): a register output changes no
# earlier than hold_early after its partition's clock pin at the fast corner, so every input
# has that minimum input delay and every output the minimum output delay -hold_early (it
# may change no earlier than that); the maximum delays above are the setup budgets.
set hold_early 100
set_input_delay -min $hold_early -clock clk [delete_from_list [all_inputs] [get_ports clk_i]]
set_output_delay -min [expr {-$hold_early}] -clock clk [all_outputs]
