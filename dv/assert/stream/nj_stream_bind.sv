// Attaches the stream checkers: nj_stream_checker to every nj_stream, nj_stream_rdata_checker
// to every data side, nj_stream_port_mux_checker to every port mux.
bind nj_stream nj_stream_checker #(
    .Cfg(Cfg)
) u_stream_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .tcdm_req_valid_o(tcdm_req_valid_o),
    .tcdm_req_o      (tcdm_req_o),
    .tcdm_gnt_i      (tcdm_gnt_i),
    .tcdm_rsp_i      (tcdm_rsp_i),
    .rsp_expected    (stage_q[1].valid && !stage_q[1].meta.bad),
    .req_valid_ref   (u_own_req.head_valid && !u_own_req.head.meta.bad),
    .lend_valid_ref  (u_lend.req_valid),
    .lend_req_valid_o(lend_req_valid_o),
    .lend_req_o      (lend_req_o),
    .lend_gnt_i      (lend_gnt_i),
    .lend_ok_i       (lend_ok_i),
    .lend_load       (lend_load),
    .own_idx_pending (u_own_req.own_idx_pending),
    .lend_pending    (lend_pending),
    .req_load_idx    (u_own_req.load_idx),
    .own_word_valid  (own_word_valid),
    .lend_word_valid (lend_word_valid),
    .idx_credit_used (idx_credit_used),
    .rd_credit_used  (u_rdata.rd_credit_used),
    .held_req        (u_own_req.slot_valid &
                      {u_own_req.slot[1].meta.read, u_own_req.slot[0].meta.read}),
    .held_stage0     (stage_q[0].valid && stage_q[0].meta.read),
    .held_stage1     (stage_q[1].valid && stage_q[1].meta.read),
    .held_inreg      (u_rdata.inreg_data),
    .held_fifo       (u_rdata.mode_wr_q ? '0 : u_rdata.fifo_count),
    .scfg_valid_i    (scfg_valid_i),
    .scfg_ready_o    (scfg_ready_o),
    .scfg_req_i      (scfg_req_i),
    .scfg_rsp_o      (scfg_rsp_o),
    .launch          (launch),
    .agen_free       (agen_free),
    .shadow_valid    (shadow_valid_q),
    .active_o        (active_o),
    .active_ref      (busy || shadow_valid_q || (u_rdata.fifo_count != '0) ||
                      u_rdata.rsp_valid_q || u_rdata.idx_valid_q || (u_rdata.wr_resv_q != '0) ||
                      scfg_rsp_o.valid || rsp_write_err || wr_err_q || !ready_q)
);

bind nj_stream_rdata nj_stream_rdata_checker #(
    .Cfg(Cfg)
) u_rdata_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .flush_i       (flush_i),
    .fifo_push     (fifo_push),
    .fifo_pop      (fifo_pop),
    .fifo_count    (fifo_count),
    .rd_credit_used(rd_credit_used),
    .inreg_keep    (inreg_keep),
    .rsp_take      (rsp_take),
    .wr_resv       (wr_resv_q),
    .mode_wr       (mode_wr_q),
    .rd_valid_o    (rd_valid_o),
    .rd_pop_i      (rd_pop_i),
    .wr_ready_o    (wr_ready_o),
    .wr_reserve_i  (wr_reserve_i),
    .wr_push_i     (wr_push_i)
);

bind nj_stream_port_mux nj_stream_port_mux_checker u_port_mux_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .own_req_valid_i (own_req_valid_i),
    .own_gnt_o       (own_gnt_o),
    .own_port_busy_i (own_port_busy_i),
    .lend_req_valid_i(lend_req_valid_i),
    .lend_gnt_o      (lend_gnt_o),
    .lend_ok_o       (lend_ok_o),
    .port_req_valid_o(port_req_valid_o),
    .port_req_o      (port_req_o),
    .port_gnt_i      (port_gnt_i),
    .lent            (lent_q)
);
