`verilator_config
// Line and branch coverage of the regression builds: dv/run.py adds this file to every
// build of the regression, with --coverage-line and --coverage-user.
//
// Scope: the RTL of rtl/ only (make coverage extracts rtl/ from the merged data). The
// environment, agents, bound checkers and formal wrappers are not instrumented, to keep
// the simulations fast; unit bench sources are instrumented but not reported.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/agents/*"
coverage_off -file "*dv/assert/*"
coverage_off -file "*dv/formal/*"
//
// Exclusions, one reason each (this file holds every one of them):
//
// The generated register blocks (rtl/ctrl/gen, rtl/dma/gen: PeakRDL-regblock output of
// rtl/ctrl/regen.sh and rtl/dma/regen.sh) are measured like the hand-written RTL. Excluded
// are the load enables of the control block's nine single-pulse fields (IRQ_CLEAR.eoc,
// .dma, .err; PERF_CTRL.clear, .snapshot; ECC_CLEAR.counts, .log; INJ_CTRL.arm, .disarm):
// the generator sets their load_next to 1 in every cycle (the write, or the clear back to
// 0), so the implicit else of "if(field_combo.<field>.load_next)" cannot occur. The
// exclusion of the if line also removes its taken arm (the line below it, the storage
// update of every cycle out of reset). Lines as numbered in the generated file: after a
// run of regen.sh, find them again (the "load_next) begin" line of each of the nine).
coverage_off -file "*rtl/ctrl/gen/nj_ctrl_regs.sv" -lines 977
coverage_off -file "*rtl/ctrl/gen/nj_ctrl_regs.sv" -lines 1003
coverage_off -file "*rtl/ctrl/gen/nj_ctrl_regs.sv" -lines 1029
coverage_off -file "*rtl/ctrl/gen/nj_ctrl_regs.sv" -lines 1116
coverage_off -file "*rtl/ctrl/gen/nj_ctrl_regs.sv" -lines 1142
coverage_off -file "*rtl/ctrl/gen/nj_ctrl_regs.sv" -lines 1484
coverage_off -file "*rtl/ctrl/gen/nj_ctrl_regs.sv" -lines 1510
coverage_off -file "*rtl/ctrl/gen/nj_ctrl_regs.sv" -lines 1697
coverage_off -file "*rtl/ctrl/gen/nj_ctrl_regs.sv" -lines 1723
//
// The SRAM model's fault-injection hook (rtl/tech/nj_tech_sram_sp.sv, inside `ifndef
// SYNTHESIS, lines as numbered there): a test-bench function that flips stored bits for the
// ECC tests. It is not synthesized, and the instances whose tests inject no fault (the L1
// cache's RAMs, most banks) never reach it.
coverage_off -file "*rtl/tech/nj_tech_sram_sp.sv" -lines 67-71
coverage_off -file "*rtl/tech/nj_tech_sram_sp.sv" -lines 84-92
