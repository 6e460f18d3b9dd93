// Attaches nj_core_checker to every nj_core instance and nj_core_counter_checker to every
// nj_core_csr instance.
bind nj_core nj_core_checker #(
    .OffloadDepth(Cfg.OffloadDepth)
) u_core_checker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .tcdm_req_valid_i  (tcdm_req_valid_o),
    .tcdm_req_i        (tcdm_req_o),
    .tcdm_gnt_i        (tcdm_gnt_i),
    .tcdm_rsp_valid_i  (tcdm_rsp_i.valid),
    .tcdm_rsp_due_i    (u_exec.u_lsu.tcdm_rsp_due),
    .periph_req_valid_i(periph_req_valid_o),
    .periph_req_i      (periph_req_o),
    .periph_req_ready_i(periph_req_ready_i),
    .ext_req_valid_i   (ext_req_valid_o),
    .ext_req_i         (ext_req_o),
    .ext_req_ready_i   (ext_req_ready_i),
    .scfg_valid_i      (scfg_valid_o),
    .scfg_req_i        (scfg_req_o),
    .scfg_ready_i      (scfg_ready_i),
    .offload_valid_i   (offload_valid_o),
    .credits_i         (($clog2(Cfg.OffloadDepth + 1))'(Cfg.OffloadDepth) -
                        u_exec.u_offload.held),
    .fetch_valid_i     (fetch_req_o.valid),
    .parked_i          (status_o.parked),
    .running_i         (running),
    .fetch_on_i        (running && !(fetch_flush_o || dbg_halted)),
    .tcdm_be_placed_i  (u_exec.u_lsu.head_q.addr[2] ? {u_exec.u_lsu.head_q.be, 4'b0000} :
                        {4'b0000, u_exec.u_lsu.head_q.be}),
    .wb_grants_i       ({u_exec.mul_res_ready, u_exec.div_res_ready, u_exec.scfg_wb_ready,
                         u_exec.sync_out_ready}),
    .sb_alloc_i        (sb_alloc_e),
    .sb_alloc_rd_i     (de_e_q.dec.rd),
    .sb_release_i      (wb_release),
    .sb_release_rd_i   (wb_release_rd),
    .sb_busy_i         (sb_busy),
    .rf_wr0_i          (early_we_e),
    .rf_wr0_rd_i       (de_e_q.dec.rd),
    .rf_wr1_i          (wb_we),
    .rf_wr1_rd_i       (wb_rd),
    .commit_i          (commit_e),
    .trap_i            (trap_e),
    .caq_push_i        (u_exec.caq_push),
    .caq_full_i        (u_exec.caq_full),
    .caq_used_i        (u_exec.u_caq.used),
    .frep_remaining_i  (u_exec.u_exec_ctrl.frep_remaining_q),
    .frep_last_i       (u_exec.u_exec_ctrl.frep_last_q),
    .valid_e_i         (valid_e_q),
    .mark_d_i          (advance_d && (de_d.dbg || de_d.irq)),
    .fpss_abort_i      (fpss_dbg_abort_o),
    .halted_i          (dbg_halted)
);

bind nj_core_csr nj_core_counter_checker u_counter_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .mcycle_lo_wr_i  (mcycle_lo_wr),
    .mcycle_hi_wr_i  (mcycle_hi_wr),
    .minstret_lo_wr_i(minstret_lo_wr),
    .minstret_hi_wr_i(minstret_hi_wr),
    .mcycle_inc_i    (mcycle_inc),
    .minstret_inc_i  (minstret_inc),
    .wdata_i         (wdata),
    .mcycle_i        ({mcycle_hi_arch.value, mcycle_lo_arch.value}),
    .minstret_i      ({minstret_hi_arch.value, minstret_lo_arch.value})
);
