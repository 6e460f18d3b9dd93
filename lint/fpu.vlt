`verilator_config
// nj_fpu's RTL needs no waivers. Linted together with dv/assert/fpu, the bound checker's
// "disable iff (!rst_ni)" samples the asynchronous reset as data; this is only the
// assertion's disable condition, not logic.
lint_off -rule SYNCASYNCNET -file "*rtl/fpss/nj_fpu.sv"
