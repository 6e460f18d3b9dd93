// nj_dma_lane_formal: proof harness of a DMA TCDM lane's read credits.
//
// Read and write requests (with skip flags, end tokens and tags), kill flags, the TCDM
// grant and response, and the response ready are free inputs: the credit properties hold
// for any grant pattern, as TCDM responses follow every request that leaves the request
// register by exactly two cycles in the lane's own tag pipeline. Reset is asserted in the
// first cycle and may be asserted again at any time.
module nj_dma_lane_formal #(
    parameter int unsigned RspDepth = 4,
    parameter int unsigned WrDepth  = 4
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     rd_valid_i,
    input nj_pkg::nj_tcdm_addr_t                    rd_addr_i,
    input logic                                     rd_skip_i,
    input nj_dma_pkg::nj_dma_tag_t                  rd_tag_i,
    input logic                                     rsp_ready_i,
    input logic                                     wr_valid_i,
    input nj_pkg::nj_tcdm_addr_t                    wr_addr_i,
    input nj_pkg::nj_tcdm_data_t                    wr_data_i,
    input nj_pkg::nj_tcdm_be_t                      wr_be_i,
    input logic                                     wr_end_i,
    input nj_dma_pkg::nj_dma_tag_t                  wr_tag_i,
    input logic               [nj_dma_pkg::NumTags-1:0] kill_i,
    input logic                                     tcdm_gnt_i,
    input nj_pkg::nj_tcdm_rsp_t                     tcdm_rsp_i
);

  logic rsp_valid;

  nj_dma_lane #(
      .RspDepth(RspDepth),
      .WrDepth (WrDepth)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rd_valid_i      (rd_valid_i),
      .rd_ready_o      (),
      .rd_addr_i       (rd_addr_i),
      .rd_skip_i       (rd_skip_i),
      .rd_tag_i        (rd_tag_i),
      .rsp_valid_o     (rsp_valid),
      .rsp_valid_next_o(),
      .rsp_ready_i     (rsp_ready_i),
      .rsp_data_o      (),
      .rsp_err_o       (),
      .rsp_tag_o       (),
      .wr_valid_i      (wr_valid_i),
      .wr_ready_o      (),
      .wr_ready_next_o (),
      .wr_addr_i       (wr_addr_i),
      .wr_data_i       (wr_data_i),
      .wr_be_i         (wr_be_i),
      .wr_end_i        (wr_end_i),
      .wr_tag_i        (wr_tag_i),
      .wr_end_o        (),
      .wr_end_next_o   (),
      .kill_i          (kill_i),
      .tcdm_req_valid_o(),
      .tcdm_req_o      (),
      .tcdm_gnt_i      (tcdm_gnt_i),
      .tcdm_rsp_i      (tcdm_rsp_i)
  );

  nj_dma_lane_formal_props #(
      .RspDepth(RspDepth)
  ) u_formal_props (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .credit_i        (u_dut.credit_q),
      .rd_take_i       (u_dut.rd_pop),
      .rsp_pop_i       (u_dut.rsp_pop),
      .rsp_push_i      (u_dut.tag_valid_s2_q && !u_dut.tag_s2_q.write),
      .rsp_push_ready_i(u_dut.rsp_push_ready)
  );

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin : proc_init
    init_q <= 1'b0;
  end

  always_comb begin : proc_assume
    if (init_q) assume (!rst_ni);
  end

endmodule
