// nj_debug_dmi: the Debug Module Interface crossing between the SoC clock domain (DMI
// port) and the cluster clock domain (debug module registers).
//
// One nj_cdc_handshake per direction. A request is taken on the SoC side when the request
// crossing is idle; on the cluster side the debug module answers it in the cycle it is
// presented, provided the response crossing is idle (dm_req_ready = dm_rsp_ready). The
// response is presented on the SoC side until taken. One request is outstanding at a time
// (the request crossing returns to idle only after its acknowledge). Latency: about three
// cycles of each clock per direction. soc_pending_o (SoC domain, register): a request is
// offered or held in the request crossing; valid while the cluster clock is stopped.
module nj_debug_dmi (
    // SoC domain
    input  logic                       soc_clk_i,
    input  logic                       soc_rst_ni,
    input  logic                       soc_req_valid_i,
    output logic                       soc_req_ready_o,
    input  nj_debug_pkg::nj_dmi_req_t  soc_req_i,
    output logic                       soc_rsp_valid_o,
    input  logic                       soc_rsp_ready_i,
    output nj_debug_pkg::nj_dmi_rsp_t  soc_rsp_o,
    output logic                       soc_pending_o,
    // cluster domain
    input  logic                       clk_i,
    input  logic                       rst_ni,
    output logic                       dm_req_valid_o,
    output nj_debug_pkg::nj_dmi_req_t  dm_req_o,
    output logic                       dm_req_ready_o,   // the debug module may answer now
    input  nj_debug_pkg::nj_dmi_rsp_t  dm_rsp_i          // answer of a presented request
);

  logic soc_req_ready;
  logic soc_pending_q;
  logic dm_req_valid;
  logic dm_rsp_ready;
  logic dm_fire;

  nj_cdc_handshake #(
      .data_t(nj_debug_pkg::nj_dmi_req_t)
  ) u_req_cdc (
      .src_clk_i  (soc_clk_i),
      .src_rst_ni (soc_rst_ni),
      .src_valid_i(soc_req_valid_i),
      .src_ready_o(soc_req_ready),
      .src_data_i (soc_req_i),
      .dst_clk_i  (clk_i),
      .dst_rst_ni (rst_ni),
      .dst_valid_o(dm_req_valid),
      .dst_ready_i(dm_rsp_ready),
      .dst_data_o (dm_req_o)
  );

  // The answer enters the response crossing in the cycle the request is taken.
  assign dm_fire = dm_req_valid && dm_rsp_ready;

  nj_cdc_handshake #(
      .data_t(nj_debug_pkg::nj_dmi_rsp_t)
  ) u_rsp_cdc (
      .src_clk_i  (clk_i),
      .src_rst_ni (rst_ni),
      .src_valid_i(dm_fire),
      .src_ready_o(dm_rsp_ready),
      .src_data_i (dm_rsp_i),
      .dst_clk_i  (soc_clk_i),
      .dst_rst_ni (soc_rst_ni),
      .dst_valid_o(soc_rsp_valid_o),
      .dst_ready_i(soc_rsp_ready_i),
      .dst_data_o (soc_rsp_o)
  );

  always_ff @(posedge soc_clk_i or negedge soc_rst_ni) begin : proc_soc_pending
    if (!soc_rst_ni) begin
      soc_pending_q <= 1'b0;
    end else begin
      soc_pending_q <= soc_req_valid_i || !soc_req_ready;
    end
  end

  assign soc_req_ready_o = soc_req_ready;
  assign soc_pending_o = soc_pending_q;
  assign dm_req_valid_o = dm_req_valid;
  assign dm_req_ready_o = dm_rsp_ready;

endmodule
