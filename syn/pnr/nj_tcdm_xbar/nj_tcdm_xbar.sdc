# Layout constraints of the TCDM crossbar (ASAP7, units ps), 500 MHz cluster clock. Budgets
# (integration guide, partition budgets): for a signal between two partitions, the sender's
# output delay plus the receiver's input delay is at least the period; delays are from the
# clock root, so a partition's budget includes its own clock insertion delay.
#   masters' requests, hold_i and the banks' busy leave registers: in at 500;
#   port_gnt_o (arbitration) leaves by 1500: the master's request queue pops within 500;
#   bank_req_valid_o, bank_req_o, bank_port_o leave by 1400 into the bank input register;
#   bank_rsp_i (SRAM output and correction) arrives at 1400; port_rsp_o leaves by 1700
#   into the master's input register.
set clk_period 2000
create_clock -name clk -period $clk_period [get_ports clk_i]

set_input_delay -max 500 -clock clk [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max 1400 -clock clk [get_ports {bank_rsp_i*}]

set_output_delay -max 500 -clock clk [get_ports {port_gnt_o*}]
set_output_delay -max 600 -clock clk [get_ports {bank_req_valid_o* bank_req_o* bank_port_o*}]
set_output_delay -max 300 -clock clk [get_ports {port_rsp_o*}]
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
#   port_req_valid_i, port_req_i of ports 6 and 7 (of 9): nj_dma's two TCDM lanes (the ports
#   after the two core complexes' three each), in from dma_early; port_gnt_o and the bank
#   requests are combinational from them, so they may change from dma_early too (minimum
#   output delay -dma_early), and every master and bank takes them from dma_early.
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
set xbar_ports 9
set xbar_dma_lo 6
set xbar_dma_hi 7
set req_bits [expr {[llength [get_ports port_req_i*]] / $xbar_ports}]
set_input_delay -min $dma_early -clock clk [concat \
  [nj_bus_bits port_req_valid_i $xbar_dma_lo $xbar_dma_hi] \
  [nj_bus_bits port_req_i [expr {$xbar_dma_lo * $req_bits}] \
     [expr {($xbar_dma_hi + 1) * $req_bits - 1}]]]
set_output_delay -min [expr {-$dma_early}] -clock clk \
  [get_ports {port_gnt_o* bank_req_valid_o* bank_req_o* bank_port_o*}]
