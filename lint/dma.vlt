`verilator_config
// DMA engine waivers.
//
// rtl/dma/gen/ is written by PeakRDL-regblock (rtl/dma/regen.sh) and committed as generated,
// never edited. Its style is the generator's: unnamed generate loops over register arrays,
// one process per field writing its own member of a shared storage struct (no bit is driven
// twice), decode helpers and address bits it computes but does not use, and size constants
// in its package that nothing reads.
lint_off -rule GENUNNAMED -file "*rtl/dma/gen/nj_dma_regs.sv"
lint_off -rule MULTIDRIVEN -file "*rtl/dma/gen/nj_dma_regs.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/gen/nj_dma_regs.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/dma/gen/nj_dma_regs_pkg.sv"

// Fill levels of the unit's FIFOs are not used (credit counters or the in-flight bound
// guard them), and the response FIFO of a lane has no push ready: credits guarantee room.
lint_off -rule PINCONNECTEMPTY -file "*rtl/dma/nj_dma*.sv" -match "*count_o*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/dma/nj_dma_lane.sv" -match "*push_ready_o*"
