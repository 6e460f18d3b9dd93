# OpenSTA timing of the synthesized L1 instruction cache at the ASAP7 slow corner.
# Run from the repository root after the flow's synth step: sta -exit syn/fetch/sta.tcl
set platform $::env(FLOW_HOME)/platforms/asap7
set results build/fetch/orfs/results/asap7/fetch_l1/base

foreach lib [glob $platform/lib/NLDM/asap7sc7p5t_*_RVT_SS_*.lib*] {
  read_liberty $lib
}
read_liberty $platform/lib/NLDM/fakeram7_64x256.lib
read_verilog $results/1_2_yosys.v
link_design nj_l1_icache
read_sdc syn/fetch/nj_l1_icache.sdc

report_checks -path_delay max -format full_clock_expanded -fields {fanout cap slew} -digits 1
report_wns
report_tns
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -format end
