// nj_fpu_fma_syn_top: synthesis and timing wrapper of the FMA unit (edge_main: FP64 lane
// and both FP32 lanes).
//
// The request is registered at the wrapper's input, as the FP subsystem's issue register
// drives the FPU, and the stage 4 result is registered at its output, as the FPU's output
// queue does, so that all four FMA stages are timed register to register.
module nj_fpu_fma_syn_top (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // request, registered here
    input  logic                                          in_valid_i,
    input  nj_fp_pkg::nj_fpu_req_t                        in_req_i,
    // result, registered here
    output logic                                          out_valid_o,
    output logic                   [nj_fp_pkg::FpWidthMax-1:0] out_result_o,
    output nj_fp_pkg::nj_fp_flags_t                       out_flags_o
);

  logic req_valid_q;
  nj_fp_pkg::nj_fpu_req_t req_q;
  logic valid_s3;
  logic [nj_fp_pkg::FpWidthMax-1:0] result_s3;
  nj_fp_pkg::nj_fp_flags_t flags_s3;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_valid
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      out_valid_o <= 1'b0;
    end else begin
      req_valid_q <= in_valid_i;
      out_valid_o <= valid_s3;
    end
  end

  always_ff @(posedge clk_i) begin : proc_data
    if (in_valid_i) req_q <= in_req_i;
    if (valid_s3) begin
      out_result_o <= result_s3;
      out_flags_o  <= flags_s3;
    end
  end

  nj_fpu_fma #(
      .Cfg(nj_cfg_pkg::NjCfgEdgeMain)
  ) i_fma (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_valid_i(req_valid_q),
      .in_req_i  (req_q),
      .valid_s3_o(valid_s3),
      .result_o  (result_s3),
      .flags_o   (flags_s3)
  );

endmodule
