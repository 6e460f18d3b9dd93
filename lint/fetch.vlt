`verilator_config
// The instruction cache only reads over AXI: the write-channel readies and the B channel
// of the shared response type are not used.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fetch/nj_l1_icache.sv" -match "*axi_rsp_i*"
// The checker scoreboard updates associative arrays with blocking assignments on purpose.
lint_off -rule BLKSEQ -file "*dv/assert/fetch/nj_l1_icache_checker.sv"
