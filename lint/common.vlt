`verilator_config
// The behavioural clock gate is a latch by design (transparent while the clock is low).
lint_off -rule LATCH -file "*rtl/tech/nj_tech_clk_gate.sv"
