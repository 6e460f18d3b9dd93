# Layout constraints of nj_axi_interconnect (ASAP7, units ps): the 500 MHz cluster clock. Budgets
# (integration guide, partition budgets): delays from the clock root; the sender's output delay
# plus the receiver's input delay of a signal between partitions is at least the period. Every
# port not named below is a register output of its sender: in at 500, out by 500 (output delay
# 1500).
set clk_period 2000
create_clock -name clk -period $clk_period [get_ports clk_i]
set_input_delay -max 500 -clock clk [delete_from_list [all_inputs] [get_ports clk_i]]
set_output_delay -max 1500 -clock clk [all_outputs]
#   sub_rsp_i: the subordinates' responses, from FIFO read selects in nj_axi_to_tcdm (out by
#   800), in at 800.
set_input_delay -max 800 -clock clk [get_ports {sub_rsp_i*}]
# Hold (integration guide, partition budgets, hold budgets): a register output changes no
# earlier than hold_early after its partition's clock pin at the fast corner, so every input
# has that minimum input delay and every output the minimum output delay -hold_early (it
# may change no earlier than that); the maximum delays above are the setup budgets.
set hold_early 100
# dma_early: a signal launched by nj_dma, whose registers the cluster's clock reaches ahead of
# this partition's (the clock advance of 400 less nj_dma's least tree delay to its blocks, 163
# at the fast corner): hold_early - 400 + 163.
set dma_early [expr {$hold_early - 400 + 163}]
set_input_delay -min $hold_early -clock clk [delete_from_list [all_inputs] [get_ports clk_i]]
set_output_delay -min [expr {-$hold_early}] -clock clk [all_outputs]
#   sub_rsp_i of subordinate 2 (of 4: TCDM, control block, DMA, external): nj_dma's register
#   window response, in from dma_early.
# The bits of a port bus from bit lo to bit hi.
proc nj_bus_bits {bus lo hi} {
  set bits {}
  foreach port [get_ports ${bus}*] {
    if {[regexp {\[([0-9]+)\]$} [get_name $port] -> bit] && $bit >= $lo && $bit <= $hi} {
      lappend bits $port
    }
  }
  return $bits
}
set axi_subs 4
set axi_sub_dma 2
set sub_rsp_bits [expr {[llength [get_ports sub_rsp_i*]] / $axi_subs}]
set_input_delay -min $dma_early -clock clk [nj_bus_bits sub_rsp_i \
  [expr {$axi_sub_dma * $sub_rsp_bits}] [expr {($axi_sub_dma + 1) * $sub_rsp_bits - 1}]]
