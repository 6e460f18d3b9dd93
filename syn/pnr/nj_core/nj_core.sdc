# Layout constraints of nj_core (ASAP7, units ps): the 500 MHz cluster clock (the core clock
# is a gated branch of it; the gate is in the core complex). Budgets (integration guide,
# partition budgets): delays from the clock root; the sender's output delay plus the
# receiver's input delay of a signal between partitions is at least the period, less 100
# for the core complex's own logic where a signal passes through it. Every port not named
# below is a register output of its sender: in at 500, out by 500 (output delay 1500).
#   fetch_rsp_i: the L0's same-cycle hit answer (out by 1200), in at 1200 into the
#   fetch/decode register;
#   tcdm_req_valid_o, tcdm_req_o: through the data-port mux of the core complex, out by
#   400 (output delay 1600); tcdm_gnt_i: the crossbar's grant (out by 1500) through the
#   mux, in at 1600; tcdm_rsp_i: the crossbar's response mux (out by 1700) through the
#   mux's routing, in at 1800 into the LSU's response register;
#   irq_i: the interrupt lines formed in the core complex from the control block's
#   registers and the synchronized external lines, in at 600; caq_retire_cnt_i: the sum of
#   two counts kept in the core complex, in at 700; periph_req_ready_i, periph_rsp_i:
#   through the cluster's peripheral demultiplexer, in at 600.
set clk_period 2000
create_clock -name clk -period $clk_period [get_ports clk_i]
set_input_delay -max 500 -clock clk [delete_from_list [all_inputs] [get_ports clk_i]]
set_output_delay -max 1500 -clock clk [all_outputs]
set_input_delay -max 1200 -clock clk [get_ports {fetch_rsp_i*}]
set_output_delay -max 1600 -clock clk [get_ports {tcdm_req_valid_o tcdm_req_o*}]
set_input_delay -max 1600 -clock clk [get_ports {tcdm_gnt_i}]
set_input_delay -max 1800 -clock clk [get_ports {tcdm_rsp_i*}]
set_input_delay -max 600 -clock clk [get_ports {irq_i* periph_req_ready_i periph_rsp_i*}]
set_input_delay -max 700 -clock clk [get_ports {caq_retire_cnt_i*}]
# hart_id_i is the hart-ID strap plus the hart's index (the cluster's hart_id_base_i, a
# strap constant while the cluster runs: the cluster SDC's false path from it).
set_false_path -from [get_ports {hart_id_i*}]
# Hold (integration guide, partition budgets, hold budgets): a register output changes no
# earlier than hold_early after its partition's clock pin at the fast corner, so every input
# has that minimum input delay and every output the minimum output delay -hold_early (it
# may change no earlier than that); the maximum delays above are the setup budgets.
set hold_early 100
set_input_delay -min $hold_early -clock clk \
  [delete_from_list [all_inputs] [get_ports clk_i]]
set_output_delay -min [expr {-$hold_early}] -clock clk [all_outputs]
