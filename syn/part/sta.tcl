# OpenSTA timing of one synthesized partition at the ASAP7 slow corner (before placement:
# ideal clocks, no wires). Environment: NJ_TOP (module), NJ_NETLIST (yosys netlist),
# NJ_SDC (constraints). Reports worst slack, the ten worst endpoints and path details.
set platform $::env(FLOW_HOME)/platforms/asap7
foreach lib [glob $platform/lib/NLDM/*RVT_SS*.lib*] {
  read_liberty $lib
}
foreach lib {fakeram_256x64 fakeram_512x8} {
  read_liberty $platform/lib/NLDM/$lib.lib
}
read_verilog $::env(NJ_NETLIST)
link_design $::env(NJ_TOP)
read_sdc $::env(NJ_SDC)
report_checks -path_delay max -group_path_count 2000 -endpoint_path_count 1 -format end
report_checks -path_delay max -group_path_count 3 -fields {fanout} -digits 1
report_wns
report_tns
