# OpenSTA timing of one synthesized partition before placement (ideal clocks, no wires).
# Environment: NJ_TOP (module), NJ_NETLIST (yosys netlist), NJ_SDC (constraints), NJ_CORNER
# (WC, the default: slow corner, setup; BC: fast corner, hold), NJ_INS (below). Reports, per
# clock (cluster clk, and soc_clk where the partition has it), every endpoint's worst slack
# and the ten worst paths. Only data pins are timed: the reset trees are unbuffered before
# placement, so the asynchronous (recovery and removal) group is left to the placed design.
set platform $::env(FLOW_HOME)/platforms/asap7
set corner WC
if {[info exists ::env(NJ_CORNER)]} {
  set corner $::env(NJ_CORNER)
}
set lib_corner [dict get {WC SS BC FF} $corner]
set delay [dict get {WC max BC min} $corner]
foreach lib [glob $platform/lib/NLDM/*RVT_${lib_corner}*.lib*] {
  read_liberty $lib
}
foreach lib {fakeram7_64x256 fakeram7_128x64 fakeram_256x64 fakeram_512x8 \
               fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64} {
  read_liberty $platform/lib/NLDM/$lib.lib
}
read_verilog $::env(NJ_NETLIST)
link_design $::env(NJ_TOP)
read_sdc $::env(NJ_SDC)
# NJ_INS (ps, optional; make pnr-screen): clock latency on every register's clock pin while the
# ports keep the ideal clock, as after clock-tree synthesis in a layout, where the insertion
# delay is charged to every output leaving through logic after its flop.
if {[info exists ::env(NJ_INS)]} {
  set_clock_latency $::env(NJ_INS) [all_registers -clock_pins]
  puts "INSERTION $::env(NJ_INS) ps on the register clock pins"
}
puts "CORNER $corner ($delay delay)"
foreach group {clk soc_clk} {
  if {[llength [get_clocks -quiet $group]]} {
    puts "CLOCK $group"
    report_checks -path_delay $delay -path_group $group -group_path_count 2000 \
      -endpoint_path_count 1 -format end
    report_checks -path_delay $delay -path_group $group -group_path_count 10 \
      -fields {fanout} -digits 1
  }
}
