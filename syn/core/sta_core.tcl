# OpenSTA timing of the synthesized nj_core netlist at the ASAP7 slow corner.
# Use: sta -no_init -exit syn/core/sta_core.tcl (from the repository root, after synth).
set platform $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib {asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
             asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
             asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $platform/$lib
}
read_verilog build/core/orfs/results/asap7/nj_core/base/1_2_yosys.v
link_design nj_core
read_sdc syn/core/nj_core.sdc
report_checks -path_delay max -group_path_count 400 -endpoint_path_count 1 -format end
report_checks -path_delay max -fields {fanout} -digits 1
report_wns
report_tns
