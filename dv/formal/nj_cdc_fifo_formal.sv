// nj_cdc_fifo_formal: proof harness of nj_cdc_fifo for SymbiYosys with two clocks.
//
// Run with multiclock on: src_clk_i and dst_clk_i are free inputs, so their edges come in
// any order and ratio. The two domain resets come from one free reset pin through an
// nj_rst_sync per domain, as in the cluster: asserted in both domains at once (in the first
// step and at any later time), released in each domain on its own clock. All handshake
// inputs and data are free. Synchronizer flops are plain flops with the tech wrapper's
// model (cdc_fifo_d4, _d8, _d4_port) or have metastability with the formal model
// dv/formal/nj_tech_sync.sv (the _meta proofs: a bit that changed just before a sampling
// edge may enter a cycle late; the per-bit checker of nj_cdc_fifo_checker asserts the
// one-bit gray steps in simulation). The properties are those of nj_cdc_fifo_formal_props
// (dv/assert/common), given the FIFO's PortFlags. PortFlags and DstHeadReg select the
// FIFO's layout-port variant (flag flops and head register; edge bounds one edge longer).
module nj_cdc_fifo_formal #(
    parameter int unsigned Depth = 4,
    parameter int unsigned DataWidth = 8,
    parameter bit PortFlags = 1'b0,
    parameter bit DstHeadReg = 1'b0,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input logic                 src_clk_i,
    input logic                 dst_clk_i,
    input logic                 rst_ni,
    input logic                 src_valid_i,
    input logic [DataWidth-1:0] src_data_i,
    input logic                 dst_ready_i,
    input logic                 track_i
);

  typedef logic [DataWidth-1:0] data_t;

  logic  src_rst_n;
  logic  dst_rst_n;
  logic  src_ready;
  logic  dst_valid;
  data_t dst_data;

  nj_rst_sync u_src_rst_sync (
      .clk_i    (src_clk_i),
      .rst_ni   (rst_ni),
      .req_i    (1'b0),
      .test_en_i(1'b0),
      .rst_no   (src_rst_n)
  );

  nj_rst_sync u_dst_rst_sync (
      .clk_i    (dst_clk_i),
      .rst_ni   (rst_ni),
      .req_i    (1'b0),
      .test_en_i(1'b0),
      .rst_no   (dst_rst_n)
  );

  nj_cdc_fifo #(
      .data_t    (data_t),
      .Depth     (Depth),
      .PortFlags (PortFlags),
      .DstHeadReg(DstHeadReg)
  ) u_dut (
      .src_clk_i  (src_clk_i),
      .src_rst_ni (src_rst_n),
      .src_valid_i(src_valid_i),
      .src_ready_o(src_ready),
      .src_data_i (src_data_i),
      .dst_clk_i  (dst_clk_i),
      .dst_rst_ni (dst_rst_n),
      .dst_valid_o(dst_valid),
      .dst_ready_i(dst_ready_i),
      .dst_data_o (dst_data)
  );

  nj_cdc_fifo_formal_props #(
      .data_t   (data_t),
      .AddrWidth(AddrWidth),
      .PortFlags(PortFlags)
  ) u_formal_props (
      .src_clk_i  (src_clk_i),
      .src_rst_ni (src_rst_n),
      .src_valid_i(src_valid_i),
      .src_ready_o(src_ready),
      .src_data_i (src_data_i),
      .dst_clk_i  (dst_clk_i),
      .dst_rst_ni (dst_rst_n),
      .dst_valid_o(dst_valid),
      .dst_ready_i(dst_ready_i),
      .dst_data_o (dst_data),
      .track_i    (track_i)
  );

  // The reset pin is low until the first source clock edge.
  logic init_q = 1'b1;

  always_ff @(posedge src_clk_i) begin : proc_init
    init_q <= 1'b0;
  end

  always_comb begin : proc_assume
    if (init_q) assume (!rst_ni);
  end

endmodule
