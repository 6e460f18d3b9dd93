// nj_axi_cdc_bridge: AXI4 clock domain crossing, one gray-pointer FIFO per channel.
//
// The source side is the subordinate face (a manager in the source clock domain drives
// src_req_i); the destination side is the manager face (drives a subordinate in the
// destination clock domain). AW, W and AR cross from source to destination, B and R from
// destination to source, each through its own nj_cdc_fifo (Depth entries; R has RDepth).
// Payloads pass unchanged, channels stay independent, nothing is reordered.
// Latency: two to three cycles of the receiving clock per crossing. Throughput: one beat
// per cycle of the slower clock on every channel (see the AXI chapter for the depth).
// Handshakes: AXI4 valid/ready on both faces; every valid and ready is a FIFO flag
// derived from registered and synchronized pointers.
// Both resets must be asserted together.
module nj_axi_cdc_bridge #(
    parameter int unsigned Depth  = 8,
    parameter int unsigned RDepth = 8
) (
    // source domain: subordinate face
    input  logic               src_clk_i,
    input  logic               src_rst_ni,
    input  nj_pkg::nj_axi_req_t src_req_i,
    output nj_pkg::nj_axi_rsp_t src_rsp_o,
    // destination domain: manager face
    input  logic               dst_clk_i,
    input  logic               dst_rst_ni,
    output nj_pkg::nj_axi_req_t dst_req_o,
    input  nj_pkg::nj_axi_rsp_t dst_rsp_i
);

  if (!nj_cfg_pkg::is_pow2(Depth) || (Depth < 4)) begin : gen_depth_check
    $error("nj_axi_cdc_bridge: Depth must be a power of two of at least 4");
  end
  if (!nj_cfg_pkg::is_pow2(RDepth) || (RDepth < 8)) begin : gen_rdepth_check
    $error("nj_axi_cdc_bridge: RDepth must be a power of two of at least 8");
  end

  // Write address: source to destination.
  nj_cdc_fifo #(
      .data_t(nj_pkg::nj_axi_ax_t),
      .Depth (Depth)
  ) u_aw_fifo (
      .src_clk_i  (src_clk_i),
      .src_rst_ni (src_rst_ni),
      .src_valid_i(src_req_i.aw_valid),
      .src_ready_o(src_rsp_o.aw_ready),
      .src_data_i (src_req_i.aw),
      .dst_clk_i  (dst_clk_i),
      .dst_rst_ni (dst_rst_ni),
      .dst_valid_o(dst_req_o.aw_valid),
      .dst_ready_i(dst_rsp_i.aw_ready),
      .dst_data_o (dst_req_o.aw)
  );

  // Write data: source to destination.
  nj_cdc_fifo #(
      .data_t(nj_pkg::nj_axi_w_t),
      .Depth (Depth)
  ) u_w_fifo (
      .src_clk_i  (src_clk_i),
      .src_rst_ni (src_rst_ni),
      .src_valid_i(src_req_i.w_valid),
      .src_ready_o(src_rsp_o.w_ready),
      .src_data_i (src_req_i.w),
      .dst_clk_i  (dst_clk_i),
      .dst_rst_ni (dst_rst_ni),
      .dst_valid_o(dst_req_o.w_valid),
      .dst_ready_i(dst_rsp_i.w_ready),
      .dst_data_o (dst_req_o.w)
  );

  // Read address: source to destination.
  nj_cdc_fifo #(
      .data_t(nj_pkg::nj_axi_ax_t),
      .Depth (Depth)
  ) u_ar_fifo (
      .src_clk_i  (src_clk_i),
      .src_rst_ni (src_rst_ni),
      .src_valid_i(src_req_i.ar_valid),
      .src_ready_o(src_rsp_o.ar_ready),
      .src_data_i (src_req_i.ar),
      .dst_clk_i  (dst_clk_i),
      .dst_rst_ni (dst_rst_ni),
      .dst_valid_o(dst_req_o.ar_valid),
      .dst_ready_i(dst_rsp_i.ar_ready),
      .dst_data_o (dst_req_o.ar)
  );

  // Write response: destination to source.
  nj_cdc_fifo #(
      .data_t(nj_pkg::nj_axi_b_t),
      .Depth (Depth)
  ) u_b_fifo (
      .src_clk_i  (dst_clk_i),
      .src_rst_ni (dst_rst_ni),
      .src_valid_i(dst_rsp_i.b_valid),
      .src_ready_o(dst_req_o.b_ready),
      .src_data_i (dst_rsp_i.b),
      .dst_clk_i  (src_clk_i),
      .dst_rst_ni (src_rst_ni),
      .dst_valid_o(src_rsp_o.b_valid),
      .dst_ready_i(src_req_i.b_ready),
      .dst_data_o (src_rsp_o.b)
  );

  // Read data: destination to source.
  nj_cdc_fifo #(
      .data_t(nj_pkg::nj_axi_r_t),
      .Depth (RDepth)
  ) u_r_fifo (
      .src_clk_i  (dst_clk_i),
      .src_rst_ni (dst_rst_ni),
      .src_valid_i(dst_rsp_i.r_valid),
      .src_ready_o(dst_req_o.r_ready),
      .src_data_i (dst_rsp_i.r),
      .dst_clk_i  (src_clk_i),
      .dst_rst_ni (src_rst_ni),
      .dst_valid_o(src_rsp_o.r_valid),
      .dst_ready_i(src_req_i.r_ready),
      .dst_data_o (src_rsp_o.r)
  );

endmodule
