# nj_cluster timing constraints (ASAP7, units ps).
#
# Two asynchronous clocks. Every crossing goes through nj_cdc_fifo (gray pointers and flop
# storage), nj_cdc_handshake or nj_tech_sync. The clocks are not declared asynchronous (a
# clock-group declaration would cut the crossings and their bound would never be checked):
# the crossings are constrained by the maximum delays below alone, which the timing report
# shows as their own path group.

set clk_period     2000
set soc_clk_period 2500
set io_delay_frac  0.3

create_clock -name clk     -period $clk_period     [get_ports clk_i]
create_clock -name soc_clk -period $soc_clk_period [get_ports soc_clk_i]

# Gray pointers into the synchronizers and the CDC FIFO storage read by the other domain:
# bounded to the shorter clock period in both directions, so the bits of one gray pointer
# arrive within one period of either clock. No set_false_path on these paths.
set_max_delay $clk_period \
  -from [get_clocks soc_clk] -to [get_clocks clk]
set_max_delay $clk_period \
  -from [get_clocks clk] -to [get_clocks soc_clk]
# Hold is not checked across the two clocks: they have no phase relation, and every
# crossing ends in a synchronizer or in FIFO storage read after its gray pointer has crossed,
# so no capture edge is tied to a launch edge (an asynchronous input such as qreqn_i, timed
# on soc_clk, would otherwise show a same-edge hold check into its synchronizer's first flop).
set_false_path -hold -from [get_clocks soc_clk] -to [get_clocks clk]
set_false_path -hold -from [get_clocks clk] -to [get_clocks soc_clk]

# Asynchronous level inputs go straight into two-flop synchronizers.
# The resets are asynchronous at the reset synchronizers; test_mode_i is static in function.
set_false_path -from [get_ports {irq_ext_i rtc_i rst_ni soc_rst_ni test_mode_i}]
# hart_id_base_i is a strap, constant while the cluster runs.
set_false_path -from [get_ports {hart_id_base_i}]

# SoC-side ports: delays on every port, a fraction of the SoC period.
set soc_inputs  [get_ports {s_axi_aw* s_axi_w* s_axi_bready s_axi_ar* s_axi_rready \
                            m_axi_awready m_axi_wready m_axi_b* m_axi_arready m_axi_r* \
                            d_axi_awready d_axi_wready d_axi_b* d_axi_arready d_axi_r* \
                            qreqn_i dmi_req_* dmi_rsp_ready_i}]
set soc_outputs [get_ports {s_axi_awready s_axi_wready s_axi_b* s_axi_arready s_axi_r* \
                            m_axi_aw* m_axi_w* m_axi_bready m_axi_ar* m_axi_rready \
                            d_axi_aw* d_axi_w* d_axi_bready d_axi_ar* d_axi_rready \
                            qacceptn_o qdeny_o qactive_o dmi_req_ready_o dmi_rsp_*}]
set_input_delay  -max [expr $soc_clk_period * $io_delay_frac] -clock soc_clk $soc_inputs
set_output_delay -max [expr $soc_clk_period * $io_delay_frac] -clock soc_clk $soc_outputs

# Cluster-side ports.
set clk_inputs  [get_ports {mbist_*_i}]
set clk_outputs [get_ports {irq_eoc_o irq_dma_o irq_err_o mbist_rdata_o mbist_rvalid_o}]
set_input_delay  -max [expr $clk_period * $io_delay_frac] -clock clk $clk_inputs
set_output_delay -max [expr $clk_period * $io_delay_frac] -clock clk $clk_outputs

# Hold at the cluster's pins: the SoC's registers change their outputs no earlier than the
# clock's edge at the cluster's pin and need no hold time after it (minimum delays 0).
set_input_delay  -min 0 -clock soc_clk $soc_inputs
set_output_delay -min 0 -clock soc_clk $soc_outputs
set_input_delay  -min 0 -clock clk $clk_inputs
set_output_delay -min 0 -clock clk $clk_outputs

# Synchronizer chains (integration guide, synchronizers): every stage of an nj_tech_sync
# chain (its flops are named <chain>/sync_q[<stage>]; synthesis keeps the chain as a module
# of its own, the layout marks its inner nets dont_touch) reaches the next stage within sync_stage_max,
# so that at least 1800 of the 2000 cluster period (2300 of the 2500 SoC period) are left for
# a metastable stage to resolve before the next one samples it, and the flops of a chain
# stay next to each other (a long wire or a buffer shows as delay).
set sync_stage_max 200
set sync_stages [dict create]
foreach cell [get_cells -quiet -hierarchical *sync_q*] {
  if {[regexp {^(.*)sync_q\\?\[([0-9]+)\\?\]} [get_full_name $cell] -> chain stage]} {
    dict lappend sync_stages $chain [list $stage $cell]
  }
}
set sync_from {}
set sync_to {}
dict for {chain stages} $sync_stages {
  set stages [lsort -integer -index 0 $stages]
  foreach from [lrange $stages 0 end-1] to [lrange $stages 1 end] {
    lappend sync_from [lindex $from 1]
    lappend sync_to [lindex $to 1]
  }
}
if {[llength $sync_from]} {
  set_max_delay $sync_stage_max -from $sync_from -to $sync_to
}
