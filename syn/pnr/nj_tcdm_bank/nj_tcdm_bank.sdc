# Layout constraints of one TCDM bank (ASAP7, units ps), 500 MHz cluster clock. Budgets
# (integration guide, partition budgets): for a signal between two partitions, the sender's
# output delay plus the receiver's input delay is at least the period; delays are from the
# clock root, so a partition's budget includes its own clock insertion delay.
#   register outputs of nj_tcdm_ctrl and nj_ctrl arrive at 500; this bank's register
#   outputs leave within 500 (output delay 1500);
#   the crossbar's arbitration and request mux: the request arrives at 1400;
#   rsp_o (SRAM output, correction) leaves within 1400 into the crossbar's response mux;
#   res_clear_o leaves within 600, is ORed over the banks and comes back at 800;
#   mbist_rdata_o (raw SRAM output) leaves within 600 for nj_tcdm_ctrl's MBIST read mux;
#   inj_used_o, from nj_tcdm_ctrl's injection and initialization registers (in at 500)
#   through the write decision, leaves within 800 for nj_tcdm_ctrl's disarm.
set clk_period 2000
create_clock -name clk -period $clk_period [get_ports clk_i]

set_input_delay -max 500 -clock clk [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max 1400 -clock clk [get_ports {req_valid_i req_i* req_src_i*}]
set_input_delay -max 800 -clock clk [get_ports {res_clear_i*}]

set_output_delay -max 1500 -clock clk [all_outputs]
set_output_delay -max 600 -clock clk [get_ports {rsp_o*}]
set_output_delay -max 1400 -clock clk [get_ports {res_clear_o* mbist_rdata_o*}]
set_output_delay -max 1200 -clock clk [get_ports {inj_used_o}]
# Hold (integration guide, partition budgets, hold budgets): a register output changes no
# earlier than hold_early after its partition's clock pin at the fast corner, so every input
# has that minimum input delay and every output the minimum output delay -hold_early (it
# may change no earlier than that); the maximum delays above are the setup budgets.
set hold_early 100
set_input_delay -min $hold_early -clock clk [delete_from_list [all_inputs] [get_ports clk_i]]
set_output_delay -min [expr {-$hold_early}] -clock clk [all_outputs]
