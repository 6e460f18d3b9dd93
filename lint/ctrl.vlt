`verilator_config
// Control block waivers.
//
// rtl/ctrl/gen/ is written by PeakRDL-regblock (rtl/ctrl/regen.sh) and committed as
// generated, never edited. Its style is the generator's: unnamed generate loops over register
// arrays, one process per field writing its own member of a shared storage struct (no bit is
// driven twice), decode helpers and address bits it computes but does not use, and size
// constants in its package that nothing reads.
lint_off -rule GENUNNAMED -file "*rtl/ctrl/gen/nj_ctrl_regs.sv"
lint_off -rule MULTIDRIVEN -file "*rtl/ctrl/gen/nj_ctrl_regs.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ctrl/gen/nj_ctrl_regs.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/ctrl/gen/nj_ctrl_regs_pkg.sv"
