`verilator_config
// The core complex's demultiplexer routes by the stream field of the configuration request;
// the unit itself ignores it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/stream/nj_stream_cfg.sv" -match "*scfg_req_i*"
// TCDM responses are qualified by the unit's own grant records (fixed latency; the bound
// checker compares them with the response valid); streams issue no SC, so sc_fail is unused.
lint_off -rule UNUSEDSIGNAL -file "*rtl/stream/nj_stream*.sv" -match "*_rsp_i*"
// Credit counts are read by the bound checker (credit invariants) and the formal proof only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/stream/nj_stream*.sv" -match "*_credit_used*"
// The index word buffer's room is reserved by the index credits (nj_fifo's checker asserts
// no push into a full FIFO).
lint_off -rule UNUSEDSIGNAL -file "*rtl/stream/nj_stream_idx.sv" -match "*word_room*"
