// Attaches nj_fpu_checker to every nj_fpu instance.
bind nj_fpu nj_fpu_checker #(
    .OutDepth (OutDepth),
    .CountBits(CountBits),
    .NumStreams(Cfg.NumStreams)
) i_nj_fpu_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .in_valid_i      (in_valid_i),
    .in_ready_o      (in_ready_o),
    .out_valid_o     (out_valid_o),
    .out_ready_i     (out_ready_i),
    .out_rsp_o       (out_rsp_o),
    .busy_o          (busy_o),
    .out_strm_push_o (out_strm_push_o),
    .in_req          (in_req),
    .queue_push      (queue_push),
    .queue_push_ready(queue_push_ready),
    .pipe_push       (pipe_push),
    .div_push        (div_push),
    .fma_valid_s3    (fma_valid_s3),
    .noncomp_valid_s3(noncomp_valid_s3),
    .conv_valid_s3   (conv_valid_s3),
    .credit_used_q   (credit_used_q)
);
