`verilator_config
// The core complex's demultiplexer routes by the stream field of the configuration request;
// the unit itself ignores it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/stream/nj_stream.sv" -match "*scfg_req_i*"
// TCDM responses are qualified by the unit's own grant record (fixed latency; the bound
// checker compares it with the response valid); streams issue no SC, so sc_fail is unused.
lint_off -rule UNUSEDSIGNAL -file "*rtl/stream/nj_stream.sv" -match "*tcdm_rsp_i*"
