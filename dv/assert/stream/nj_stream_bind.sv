// Attaches nj_stream_checker to every nj_stream instance.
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
    .fifo_push       (fifo_push),
    .fifo_pop        (fifo_pop),
    .fifo_count      (fifo_count),
    .rd_used         (rd_used),
    .wr_resv         (wr_resv_q),
    .mode_wr         (mode_wr_q),
    .flush_i         (flush_i),
    .rd_valid_o      (rd_valid_o),
    .rd_pop_i        (rd_pop_i),
    .wr_ready_o      (wr_ready_o),
    .wr_reserve_i    (wr_reserve_i),
    .wr_push_i       (wr_push_i),
    .scfg_valid_i    (scfg_valid_i),
    .scfg_ready_o    (scfg_ready_o),
    .scfg_req_i      (scfg_req_i),
    .scfg_rsp_o      (scfg_rsp_o),
    .launch          (launch),
    .agen_free       (agen_free),
    .shadow_valid    (shadow_valid_q)
);
