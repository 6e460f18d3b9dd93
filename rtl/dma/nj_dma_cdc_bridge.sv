// nj_dma_cdc_bridge: clock domain crossing of the DMA's AXI4 manager.
//
// The cluster face (clk_i) is driven by the DMA's read and write engines; the SoC face
// (soc_clk_i) is the manager port of nj_cluster. One nj_cdc_fifo per channel carries the
// payload unchanged: AW, W, AR and B with Depth entries, R with RDepth (at least 8, so that
// the pointer synchronization round trip never throttles 400 MHz R beats into the 500 MHz
// side). Data fields are DataWidth bits. Channels stay independent; nothing is reordered.
// Latency: three to four cycles of the receiving clock per crossing. Throughput: one beat
// per cycle of the slower clock on every channel. Handshakes: AXI4 valid/ready on both
// faces, every valid and ready a flop of its FIFO (PortFlags); B and R leave the cluster
// face from head registers (DstHeadReg), every other payload output from the FIFO storage
// flops through the read mux on the SoC face. Both resets must be asserted together.
module nj_dma_cdc_bridge #(
    parameter int unsigned DataWidth = 512,
    parameter int unsigned Depth     = 8,
    parameter int unsigned RDepth    = 16
) (
    // cluster domain: faces the DMA engines
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   aw_valid_i,
    output logic                                   aw_ready_o,
    input  nj_dma_pkg::nj_dma_ax_t                 aw_i,
    input  logic                                   w_valid_i,
    output logic                                   w_ready_o,
    input  logic                   [DataWidth-1:0] w_data_i,
    input  logic                   [DataWidth/8-1:0] w_strb_i,
    input  logic                                   w_last_i,
    output logic                                   b_valid_o,
    input  logic                                   b_ready_i,
    output nj_dma_pkg::nj_dma_b_t                  b_o,
    input  logic                                   ar_valid_i,
    output logic                                   ar_ready_o,
    input  nj_dma_pkg::nj_dma_ax_t                 ar_i,
    output logic                                   r_valid_o,
    input  logic                                   r_ready_i,
    output logic [nj_dma_pkg::DmaIdWidth-1:0]      r_id_o,
    output logic                   [DataWidth-1:0] r_data_o,
    output nj_pkg::nj_axi_resp_e                   r_resp_o,
    output logic                                   r_last_o,
    // SoC domain: the AXI4 manager port
    input  logic                                   soc_clk_i,
    input  logic                                   soc_rst_ni,
    output logic                                   soc_aw_valid_o,
    input  logic                                   soc_aw_ready_i,
    output nj_dma_pkg::nj_dma_ax_t                 soc_aw_o,
    output logic                                   soc_w_valid_o,
    input  logic                                   soc_w_ready_i,
    output logic                   [DataWidth-1:0] soc_w_data_o,
    output logic                   [DataWidth/8-1:0] soc_w_strb_o,
    output logic                                   soc_w_last_o,
    input  logic                                   soc_b_valid_i,
    output logic                                   soc_b_ready_o,
    input  nj_dma_pkg::nj_dma_b_t                  soc_b_i,
    output logic                                   soc_ar_valid_o,
    input  logic                                   soc_ar_ready_i,
    output nj_dma_pkg::nj_dma_ax_t                 soc_ar_o,
    input  logic                                   soc_r_valid_i,
    output logic                                   soc_r_ready_o,
    input  logic [nj_dma_pkg::DmaIdWidth-1:0]      soc_r_id_i,
    input  logic                   [DataWidth-1:0] soc_r_data_i,
    input  nj_pkg::nj_axi_resp_e                   soc_r_resp_i,
    input  logic                                   soc_r_last_i
);

  if (!nj_cfg_pkg::is_pow2(Depth) || (Depth < 4)) begin : gen_depth_check
    $error("nj_dma_cdc_bridge: Depth must be a power of two of at least 4");
  end
  if (!nj_cfg_pkg::is_pow2(RDepth) || (RDepth < 8)) begin : gen_rdepth_check
    $error("nj_dma_cdc_bridge: RDepth must be a power of two of at least 8");
  end

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic [DataWidth/8-1:0] strb;
    logic last;
  } w_beat_t;

  typedef struct packed {
    logic [nj_dma_pkg::DmaIdWidth-1:0] id;
    logic [DataWidth-1:0] data;
    nj_pkg::nj_axi_resp_e resp;
    logic last;
  } r_beat_t;

  w_beat_t w_in;
  w_beat_t w_out;
  r_beat_t r_in;
  r_beat_t r_out;

  assign w_in.data = w_data_i;
  assign w_in.strb = w_strb_i;
  assign w_in.last = w_last_i;
  assign soc_w_data_o = w_out.data;
  assign soc_w_strb_o = w_out.strb;
  assign soc_w_last_o = w_out.last;
  assign r_in.id = soc_r_id_i;
  assign r_in.data = soc_r_data_i;
  assign r_in.resp = soc_r_resp_i;
  assign r_in.last = soc_r_last_i;
  assign r_id_o = r_out.id;
  assign r_data_o = r_out.data;
  assign r_resp_o = r_out.resp;
  assign r_last_o = r_out.last;

  nj_cdc_fifo #(
      .data_t    (nj_dma_pkg::nj_dma_ax_t),
      .Depth     (Depth),
      .PortFlags (1'b1),
      .DstHeadReg(1'b0)
  ) u_aw_fifo (
      .src_clk_i  (clk_i),
      .src_rst_ni (rst_ni),
      .src_valid_i(aw_valid_i),
      .src_ready_o(aw_ready_o),
      .src_data_i (aw_i),
      .dst_clk_i  (soc_clk_i),
      .dst_rst_ni (soc_rst_ni),
      .dst_valid_o(soc_aw_valid_o),
      .dst_ready_i(soc_aw_ready_i),
      .dst_data_o (soc_aw_o)
  );

  nj_cdc_fifo #(
      .data_t    (w_beat_t),
      .Depth     (Depth),
      .PortFlags (1'b1),
      .DstHeadReg(1'b0)
  ) u_w_fifo (
      .src_clk_i  (clk_i),
      .src_rst_ni (rst_ni),
      .src_valid_i(w_valid_i),
      .src_ready_o(w_ready_o),
      .src_data_i (w_in),
      .dst_clk_i  (soc_clk_i),
      .dst_rst_ni (soc_rst_ni),
      .dst_valid_o(soc_w_valid_o),
      .dst_ready_i(soc_w_ready_i),
      .dst_data_o (w_out)
  );

  nj_cdc_fifo #(
      .data_t    (nj_dma_pkg::nj_dma_ax_t),
      .Depth     (Depth),
      .PortFlags (1'b1),
      .DstHeadReg(1'b0)
  ) u_ar_fifo (
      .src_clk_i  (clk_i),
      .src_rst_ni (rst_ni),
      .src_valid_i(ar_valid_i),
      .src_ready_o(ar_ready_o),
      .src_data_i (ar_i),
      .dst_clk_i  (soc_clk_i),
      .dst_rst_ni (soc_rst_ni),
      .dst_valid_o(soc_ar_valid_o),
      .dst_ready_i(soc_ar_ready_i),
      .dst_data_o (soc_ar_o)
  );

  nj_cdc_fifo #(
      .data_t    (nj_dma_pkg::nj_dma_b_t),
      .Depth     (Depth),
      .PortFlags (1'b1),
      .DstHeadReg(1'b1)
  ) u_b_fifo (
      .src_clk_i  (soc_clk_i),
      .src_rst_ni (soc_rst_ni),
      .src_valid_i(soc_b_valid_i),
      .src_ready_o(soc_b_ready_o),
      .src_data_i (soc_b_i),
      .dst_clk_i  (clk_i),
      .dst_rst_ni (rst_ni),
      .dst_valid_o(b_valid_o),
      .dst_ready_i(b_ready_i),
      .dst_data_o (b_o)
  );

  nj_cdc_fifo #(
      .data_t    (r_beat_t),
      .Depth     (RDepth),
      .PortFlags (1'b1),
      .DstHeadReg(1'b1)
  ) u_r_fifo (
      .src_clk_i  (soc_clk_i),
      .src_rst_ni (soc_rst_ni),
      .src_valid_i(soc_r_valid_i),
      .src_ready_o(soc_r_ready_o),
      .src_data_i (r_in),
      .dst_clk_i  (clk_i),
      .dst_rst_ni (rst_ni),
      .dst_valid_o(r_valid_o),
      .dst_ready_i(r_ready_i),
      .dst_data_o (r_out)
  );

endmodule
