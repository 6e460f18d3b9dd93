`verilator_config
// Package constants and encodings are each used by a subset of the units; a unit that
// does not use one must not make the package warn.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"
// Helper functions take the whole configuration record and read only the fields they need.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/nj_cfg_pkg.sv" -match "*function variable*cfg*"
