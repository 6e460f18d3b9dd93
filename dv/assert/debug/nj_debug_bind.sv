// Attaches the debug checkers to every nj_debug and nj_core_debug instance.
bind nj_debug nj_debug_checker #(
    .NumHarts(NumHarts)
) u_debug_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .soc_clk_i      (soc_clk_i),
    .soc_rst_ni     (soc_rst_ni),
    .dmi_req_valid_i(dmi_req_valid_i),
    .dmi_req_ready_i(dmi_req_ready_o),
    .dmi_req_i      (dmi_req_i),
    .dmi_rsp_valid_i(dmi_rsp_valid_o),
    .dmi_rsp_ready_i(dmi_rsp_ready_i),
    .dmi_rsp_i      (dmi_rsp_o),
    .cmd_valid_i    (cmd_valid),
    .cmd_ack_i      (cmd_ack),
    .halted_i       (halted),
    .resumereq_i    (resumereq),
    .sel_i          (u_abstract.sel_q),
    .busy_i         (busy),
    .cmd_regno_i    (cmd_regno),
    .cmd_wdata_i    (cmd_wdata),
    .cmd_write_i    (cmd_write),
    .ndmreset_i     (ndmreset_o),
    .sys_rst_held_i (sys_rst_held_i),
    .dmstatus_i     (dmstatus)
);

bind nj_core_debug nj_core_debug_checker u_core_debug_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cmd_valid_i   (dbg_req_i.cmd_valid),
    .cmd_ack_i     (dbg_rsp_o.cmd_ack),
    .halted_i      (halted_q),
    .enter_i       (enter_i),
    .resume_i      (resume_o),
    .fp_req_valid_i(fp_req_o.valid),
    .gpr_we_i      (gpr_we_o),
    .csr_we_i      (csr_we_o)
);
