`verilator_config
// The shared packages define constants and helper functions for every unit; linted with
// nj_core alone, the ones other units use are reported as unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"
// cfg_check and tcdm_ports read only some fields of the configuration record.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/nj_cfg_pkg.sv"
