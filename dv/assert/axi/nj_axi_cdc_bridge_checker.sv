// nj_axi_cdc_bridge_checker: assertions of one nj_axi_cdc_bridge, bound per instance.
//
// AXI4 protocol on the subordinate face (source clock) and on the manager face
// (destination clock): handshakes held, bursts legal, W counts, B and R IDs known and R
// last placed. The crossing FIFOs only push when not full and pop when not empty by
// construction; a lost or duplicated beat shows as a W count, B or R error on one face.
// A face's rules hold while its side is out of reset, except from the other side's reset
// assertion up to this side's own reset: a side in reset alone shows its pointers at 0 to
// the other side, whose face means nothing until it is reset too. A side released before
// the other (both reset) is meaningful at once: the reset sequence after ndmreset releases
// the host slave's SoC side first, and the SoC-face drain may pass a handshake then.
// Drains: src_drain_i (dst_drain_i), in the face's clock domain, is high while a drain in
// front of the subordinate face holds AW, W and AR low (in front of the manager face, B
// and R); a valid it withdraws there is not flagged, every other rule stays on.
module nj_axi_cdc_bridge_checker (
    input logic                src_clk_i,
    input logic                src_rst_ni,
    input nj_pkg::nj_axi_req_t src_req_i,
    input nj_pkg::nj_axi_rsp_t src_rsp_i,
    // a drain holds the subordinate face's AW, W and AR valids low (source clock)
    input logic                src_drain_i,
    input logic                dst_clk_i,
    input logic                dst_rst_ni,
    input nj_pkg::nj_axi_req_t dst_req_i,
    input nj_pkg::nj_axi_rsp_t dst_rsp_i,
    // a drain holds the manager face's B and R valids low (destination clock)
    input logic                dst_drain_i
);

  // A face is stale from the other side's reset assertion (while its own side is out of
  // reset) until its own side's reset asserts.
  logic src_stale;
  logic dst_stale;
  initial src_stale = 1'b0;
  initial dst_stale = 1'b0;

  always @(negedge dst_rst_ni or negedge src_rst_ni) begin : proc_src_stale
    src_stale <= src_rst_ni && !dst_rst_ni;
  end

  always @(negedge src_rst_ni or negedge dst_rst_ni) begin : proc_dst_stale
    dst_stale <= dst_rst_ni && !src_rst_ni;
  end

  nj_axi_protocol_checker #(
      .CheckIdLow(1'b0)
  ) u_src (
      .clk_i      (src_clk_i),
      .rst_ni     (src_rst_ni && !src_stale),
      .req_i      (src_req_i),
      .rsp_i      (src_rsp_i),
      .req_drain_i(src_drain_i),
      .rsp_drain_i(1'b0)
  );

  nj_axi_protocol_checker #(
      .CheckIdLow(1'b0)
  ) u_dst (
      .clk_i      (dst_clk_i),
      .rst_ni     (dst_rst_ni && !dst_stale),
      .req_i      (dst_req_i),
      .rsp_i      (dst_rsp_i),
      .req_drain_i(1'b0),
      .rsp_drain_i(dst_drain_i)
  );

endmodule
