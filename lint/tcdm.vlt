`verilator_config
// TCDM unit (rtl/tcdm, the SECDED encoder and decoder in rtl/common, dv/assert/tcdm):
// lint-clean under -Wall without waivers.
