// Attaches the sequencer's proved properties (nj_fpss_seq_formal_props, with the FREP
// reference nj_fpss_seq_ref of dv/formal/models) to every nj_fpss_seq instance.
bind nj_fpss_seq nj_fpss_seq_formal_props #(
    .Cfg(Cfg)
) u_seq_formal_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .q_valid_i      (q_valid_i),
    .q_data_i       (q_data_i),
    .q_count_i      (q_count_i),
    .q_push_i       (q_push_i),
    .q_pop_o        (q_pop_o),
    .abort_i        (abort_i),
    .s0_ready_i     (s0_ready_i),
    .s0_valid_o     (s0_valid_o),
    .s0_instr_o     (s0_instr_o),
    .s0_op_a_o      (s0_op_a_o),
    .s0_int_result_o(s0_int_result_o),
    .s0_discard_o   (s0_discard_o),
    .idle_o         (idle_o),
    .loop_valid_i   ({loop_q[1].valid, loop_q[0].valid}),
    .trk_arm_i      (1'b0)
);
