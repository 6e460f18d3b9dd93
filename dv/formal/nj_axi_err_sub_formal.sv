// nj_axi_err_sub_formal: proof harness of the interconnect's decode-error subordinate.
//
// Every request field, valid and ready is a free input; the properties are those of
// nj_axi_err_sub_formal_props (dv/assert/axi). Reset is asserted in the first cycle and
// may be asserted again at any time.
module nj_axi_err_sub_formal (
    input logic                clk_i,
    input logic                rst_ni,
    input nj_pkg::nj_axi_req_t axi_req_i
);

  nj_pkg::nj_axi_rsp_t axi_rsp;

  nj_axi_err_sub u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .axi_req_i(axi_req_i),
      .axi_rsp_o(axi_rsp)
  );

  nj_axi_err_sub_formal_props u_formal_props (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .axi_req_i(axi_req_i),
      .axi_rsp_i(axi_rsp),
      .wr_busy_i(u_dut.wr_busy_q),
      .b_valid_i(u_dut.b_valid_q),
      .rd_busy_i(u_dut.rd_busy_q),
      .rd_left_i(u_dut.rd_left_q),
      .rd_last_i(u_dut.rd_last_q)
  );

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin : proc_init
    init_q <= 1'b0;
  end

  always_comb begin : proc_assume
    if (init_q) assume (!rst_ni);
  end

endmodule
