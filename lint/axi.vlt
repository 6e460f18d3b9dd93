`verilator_config
// Shared packages hold constants and helpers of every unit; a unit linted alone leaves
// most of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/nj_cfg_pkg.sv" -match "*function variable*cfg*"
// FIFO status outputs the design does not need are left open: fill levels, push_ready of
// FIFOs whose room is reserved by credits or counters, pop_valid of the read-half FIFO
// that is only popped for an outstanding read. The unit's checkers flag a push into a full
// credit-reserved FIFO (modelled occupancy) and a response without an outstanding request.
lint_off -rule PINCONNECTEMPTY -file "*rtl/axi/nj_axi_*.sv"
// The adapter does not interpret lock, cache, prot and qos, and ends a write burst by the
// AW length, not by W last (a mismatch is flagged by the bound checker).
lint_off -rule UNUSEDSIGNAL -file "*rtl/axi/nj_axi_to_tcdm.sv" -match "*axi_req_i*"
// TCDM responses are qualified by the adapter's own tag pipeline (fixed latency; the bound
// checker compares it with the response valid); the adapter issues no SC, so sc_fail is
// unused.
lint_off -rule UNUSEDSIGNAL -file "*rtl/axi/nj_axi_to_tcdm.sv" -match "*tcdm_rsp_i*"
