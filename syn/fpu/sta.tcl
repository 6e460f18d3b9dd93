# OpenSTA at the ASAP7 slow corner on the synthesized FMA netlist.
# Run from the repository root: sta -no_init -exit syn/fpu/sta.tcl
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
             OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
             SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$lib
}
set res_dir build/fpu/orfs/results/asap7/fpu_fma/base
read_verilog $res_dir/1_2_yosys.v
link_design nj_fpu_fma_syn_top
read_sdc syn/fpu/constraint.sdc
report_checks -path_delay max -format full -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
# Worst path into each FMA stage's registers.
foreach {stage pattern} {s1 *_s1_q* s2 *_s2_q* s3 *_s3_q* s4 out_result_o_reg* s4f out_flags_o_reg*} {
  set pins [get_pins -hierarchical -quiet "$pattern/D"]
  if {[llength $pins] > 0} {
    puts "=== stage $stage"
    report_checks -path_delay max -to $pins -format end -digits 1 -group_path_count 1
  }
}
