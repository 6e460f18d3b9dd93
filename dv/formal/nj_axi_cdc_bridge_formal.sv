// nj_axi_cdc_bridge_formal: proof harness of nj_axi_cdc_bridge for SymbiYosys with two
// clocks and synchronizers with metastability.
//
// Run with multiclock on: src_clk_i and dst_clk_i are free inputs, so their edges come in
// any order and ratio. The synchronizers are the formal model dv/formal/nj_tech_sync.sv (a
// bit that changed just before a sampling edge may enter a cycle late). Both domain resets
// come from one free reset pin through an nj_rst_sync per domain, as in the cluster and as
// the AXI chapter requires (asserted together, in the first step and at any later time;
// released in each domain on its own clock, possibly a cycle late). The bridge has its
// cluster parameters (Depth and RDepth 8, the host bridge's and the narrow master's) and
// the full nj_pkg payloads. Every request field from the manager and every response field
// from the subordinate is free: no interface rule is assumed. Properties:
// nj_axi_cdc_bridge_formal_props on the two faces, and nj_cdc_fifo_formal_props per
// channel on the bridge's ports (no beat created or lost, order and payload of a tracked
// beat picked by a free track input per channel). Channels selects the channels whose
// properties are instantiated (bits AW, W, AR, B, R from 0), so that one proof can take a
// few channels (the others' FIFOs then drive nothing and drop out of the model). Data
// abstraction: the bridge carries the full payloads, but the properties see the first and
// the last bit of each payload (every payload bit takes the same path through the FIFO
// storage; the struct-level connections, which channel's payload enters which FIFO and
// leaves on which port, are what differs); the other bits are masked to zero before the
// properties, so their storage drops out of the model.
module nj_axi_cdc_bridge_formal #(
    parameter logic [4:0] Channels = 5'b11111
) (
    input logic                src_clk_i,
    input logic                dst_clk_i,
    input logic                rst_ni,
    input nj_pkg::nj_axi_req_t src_req_i,
    input nj_pkg::nj_axi_rsp_t dst_rsp_i,
    input logic                track_aw_i,
    input logic                track_w_i,
    input logic                track_ar_i,
    input logic                track_b_i,
    input logic                track_r_i
);

  import nj_pkg::*;

  localparam int unsigned Depth = HostCdcDepth;
  localparam int unsigned RDepth = HostCdcRDepth;
  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned RAddrWidth = $clog2(RDepth);
  localparam int unsigned ChAw = 0;
  localparam int unsigned ChW = 1;
  localparam int unsigned ChAr = 2;
  localparam int unsigned ChB = 3;
  localparam int unsigned ChR = 4;

  // Payload bits seen by the properties.
  localparam int unsigned AxBits = $bits(nj_axi_ax_t);
  localparam int unsigned WBits = $bits(nj_axi_w_t);
  localparam int unsigned BBits = $bits(nj_axi_b_t);
  localparam int unsigned RBits = $bits(nj_axi_r_t);
  localparam nj_axi_ax_t AxLanes = nj_axi_ax_t'({1'b1, {(AxBits - 2) {1'b0}}, 1'b1});
  localparam nj_axi_w_t WLanes = nj_axi_w_t'({1'b1, {(WBits - 2) {1'b0}}, 1'b1});
  localparam nj_axi_b_t BLanes = nj_axi_b_t'({1'b1, {(BBits - 2) {1'b0}}, 1'b1});
  localparam nj_axi_r_t RLanes = nj_axi_r_t'({1'b1, {(RBits - 2) {1'b0}}, 1'b1});

  logic        src_rst_n;
  logic        dst_rst_n;
  nj_axi_rsp_t src_rsp;
  nj_axi_req_t dst_req;
  // The four faces as the properties see them: payloads masked to the lanes above.
  nj_axi_req_t src_req_seen;
  nj_axi_rsp_t src_rsp_seen;
  nj_axi_req_t dst_req_seen;
  nj_axi_rsp_t dst_rsp_seen;

  always_comb begin : proc_lanes
    src_req_seen    = src_req_i;
    src_req_seen.aw = src_req_i.aw & AxLanes;
    src_req_seen.w  = src_req_i.w & WLanes;
    src_req_seen.ar = src_req_i.ar & AxLanes;
    dst_req_seen    = dst_req;
    dst_req_seen.aw = dst_req.aw & AxLanes;
    dst_req_seen.w  = dst_req.w & WLanes;
    dst_req_seen.ar = dst_req.ar & AxLanes;
    src_rsp_seen    = src_rsp;
    src_rsp_seen.b  = src_rsp.b & BLanes;
    src_rsp_seen.r  = src_rsp.r & RLanes;
    dst_rsp_seen    = dst_rsp_i;
    dst_rsp_seen.b  = dst_rsp_i.b & BLanes;
    dst_rsp_seen.r  = dst_rsp_i.r & RLanes;
  end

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

  nj_axi_cdc_bridge #(
      .Depth (Depth),
      .RDepth(RDepth)
  ) u_dut (
      .src_clk_i (src_clk_i),
      .src_rst_ni(src_rst_n),
      .src_req_i (src_req_i),
      .src_rsp_o (src_rsp),
      .dst_clk_i (dst_clk_i),
      .dst_rst_ni(dst_rst_n),
      .dst_req_o (dst_req),
      .dst_rsp_i (dst_rsp_i)
  );

  nj_axi_cdc_bridge_formal_props #(
      .Channels(Channels)
  ) u_formal_props (
      .src_clk_i (src_clk_i),
      .src_rst_ni(src_rst_n),
      .src_req_i (src_req_seen),
      .src_rsp_i (src_rsp_seen),
      .dst_clk_i (dst_clk_i),
      .dst_rst_ni(dst_rst_n),
      .dst_req_i (dst_req_seen),
      .dst_rsp_i (dst_rsp_seen)
  );

  // One crossing's properties per selected channel, on the bridge's ports.
  if (Channels[ChAw]) begin : gen_aw_props
    nj_cdc_fifo_formal_props #(
        .data_t   (nj_axi_ax_t),
        .AddrWidth(AddrWidth)
    ) u_aw_props (
        .src_clk_i  (src_clk_i),
        .src_rst_ni (src_rst_n),
        .src_valid_i(src_req_i.aw_valid),
        .src_ready_o(src_rsp.aw_ready),
        .src_data_i (src_req_seen.aw),
        .dst_clk_i  (dst_clk_i),
        .dst_rst_ni (dst_rst_n),
        .dst_valid_o(dst_req.aw_valid),
        .dst_ready_i(dst_rsp_i.aw_ready),
        .dst_data_o (dst_req_seen.aw),
        .track_i    (track_aw_i)
    );
  end

  if (Channels[ChW]) begin : gen_w_props
    nj_cdc_fifo_formal_props #(
        .data_t   (nj_axi_w_t),
        .AddrWidth(AddrWidth)
    ) u_w_props (
        .src_clk_i  (src_clk_i),
        .src_rst_ni (src_rst_n),
        .src_valid_i(src_req_i.w_valid),
        .src_ready_o(src_rsp.w_ready),
        .src_data_i (src_req_seen.w),
        .dst_clk_i  (dst_clk_i),
        .dst_rst_ni (dst_rst_n),
        .dst_valid_o(dst_req.w_valid),
        .dst_ready_i(dst_rsp_i.w_ready),
        .dst_data_o (dst_req_seen.w),
        .track_i    (track_w_i)
    );
  end

  if (Channels[ChAr]) begin : gen_ar_props
    nj_cdc_fifo_formal_props #(
        .data_t   (nj_axi_ax_t),
        .AddrWidth(AddrWidth)
    ) u_ar_props (
        .src_clk_i  (src_clk_i),
        .src_rst_ni (src_rst_n),
        .src_valid_i(src_req_i.ar_valid),
        .src_ready_o(src_rsp.ar_ready),
        .src_data_i (src_req_seen.ar),
        .dst_clk_i  (dst_clk_i),
        .dst_rst_ni (dst_rst_n),
        .dst_valid_o(dst_req.ar_valid),
        .dst_ready_i(dst_rsp_i.ar_ready),
        .dst_data_o (dst_req_seen.ar),
        .track_i    (track_ar_i)
    );
  end

  // B and R cross from the destination domain to the source domain.
  if (Channels[ChB]) begin : gen_b_props
    nj_cdc_fifo_formal_props #(
        .data_t   (nj_axi_b_t),
        .AddrWidth(AddrWidth)
    ) u_b_props (
        .src_clk_i  (dst_clk_i),
        .src_rst_ni (dst_rst_n),
        .src_valid_i(dst_rsp_i.b_valid),
        .src_ready_o(dst_req.b_ready),
        .src_data_i (dst_rsp_seen.b),
        .dst_clk_i  (src_clk_i),
        .dst_rst_ni (src_rst_n),
        .dst_valid_o(src_rsp.b_valid),
        .dst_ready_i(src_req_i.b_ready),
        .dst_data_o (src_rsp_seen.b),
        .track_i    (track_b_i)
    );
  end

  if (Channels[ChR]) begin : gen_r_props
    nj_cdc_fifo_formal_props #(
        .data_t   (nj_axi_r_t),
        .AddrWidth(RAddrWidth)
    ) u_r_props (
        .src_clk_i  (dst_clk_i),
        .src_rst_ni (dst_rst_n),
        .src_valid_i(dst_rsp_i.r_valid),
        .src_ready_o(dst_req.r_ready),
        .src_data_i (dst_rsp_seen.r),
        .dst_clk_i  (src_clk_i),
        .dst_rst_ni (src_rst_n),
        .dst_valid_o(src_rsp.r_valid),
        .dst_ready_i(src_req_i.r_ready),
        .dst_data_o (src_rsp_seen.r),
        .track_i    (track_r_i)
    );
  end

  // The reset pin is low until the first source clock edge.
  logic init_q = 1'b1;

  always_ff @(posedge src_clk_i) begin : proc_init
    init_q <= 1'b0;
  end

  always_comb begin : proc_assume
    if (init_q) assume (!rst_ni);
  end

endmodule
