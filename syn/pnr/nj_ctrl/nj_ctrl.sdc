# Layout constraints of nj_ctrl (ASAP7, units ps): the 500 MHz cluster clock. Budgets (integration
# guide, partition budgets): delays from the clock root; the sender's output delay plus the
# receiver's input delay of a signal between partitions is at least the period. Every port not
# named below is a register output of its sender: in at 500, out by 500 (output delay 1500).
set clk_period 2000
create_clock -name clk -period $clk_period [get_ports clk_i]
set_input_delay -max 500 -clock clk [delete_from_list [all_inputs] [get_ports clk_i]]
set_output_delay -max 1500 -clock clk [all_outputs]
# Hold (integration guide, partition budgets, hold budgets): a register output changes no
# earlier than hold_early after its partition's clock pin at the fast corner, so every input
# has that minimum input delay and every output the minimum output delay -hold_early (it
# may change no earlier than that); the maximum delays above are the setup budgets.
set hold_early 100
set_input_delay -min $hold_early -clock clk [delete_from_list [all_inputs] [get_ports clk_i]]
set_output_delay -min [expr {-$hold_early}] -clock clk [all_outputs]
