// nj_dma_lane: one 64-bit TCDM lane of the DMA engine.
//
// A read request FIFO and a write request FIFO (the lane's buffers) share the lane's TCDM
// master port, alternating when both have work. An access leaves the request register
// (nj_skid_buffer) and stays stable until granted. A word without bytes of the transfer, a
// write with no byte enable, an end token and any word of a killed transfer are not
// accessed: they pass through the request register and the tag pipeline without a request,
// so responses stay in order. Reads are requested only with a credit (a free entry of the
// response FIFO), as TCDM responses arrive exactly TcdmLatency cycles after the grant and
// cannot be held off. A write end token returns on wr_end_o after every earlier write
// response of the lane. err of a read response is kept only for a word that was accessed.
// Latency: request register one cycle after the push; response two cycles after the grant,
// in the response FIFO one cycle later. Handshakes: FIFO pushes and the response pop are
// valid/ready; TCDM req/gnt, response valid without ready.
module nj_dma_lane #(
    parameter int unsigned RspDepth = 4,
    parameter int unsigned WrDepth  = 4
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // read requests
    input  logic                                     rd_valid_i,
    output logic                                     rd_ready_o,
    input  nj_pkg::nj_tcdm_addr_t                    rd_addr_i,
    input  logic                                     rd_skip_i,
    input  nj_dma_pkg::nj_dma_tag_t                  rd_tag_i,
    // read responses, in request order
    output logic                                     rsp_valid_o,
    input  logic                                     rsp_ready_i,
    output nj_pkg::nj_tcdm_data_t                    rsp_data_o,
    output logic                                     rsp_err_o,
    output nj_dma_pkg::nj_dma_tag_t                  rsp_tag_o,
    // write requests and end tokens
    input  logic                                     wr_valid_i,
    output logic                                     wr_ready_o,
    input  nj_pkg::nj_tcdm_addr_t                    wr_addr_i,
    input  nj_pkg::nj_tcdm_data_t                    wr_data_i,
    input  nj_pkg::nj_tcdm_be_t                      wr_be_i,
    input  logic                                     wr_end_i,
    input  nj_dma_pkg::nj_dma_tag_t                  wr_tag_i,
    output logic                                     wr_end_o,
    // killed transfers, by tag
    input  logic             [nj_dma_pkg::NumTags-1:0] kill_i,
    // TCDM master port
    output logic                                     tcdm_req_valid_o,
    output nj_pkg::nj_tcdm_req_t                     tcdm_req_o,
    input  logic                                     tcdm_gnt_i,
    input  nj_pkg::nj_tcdm_rsp_t                     tcdm_rsp_i
);

  import nj_pkg::*;
  import nj_dma_pkg::*;

  localparam int unsigned CreditWidth = $clog2(RspDepth + 1);

  if (TcdmLatency != 2) begin : gen_latency_check
    $error("nj_dma_lane: the tag pipeline assumes TcdmLatency == 2");
  end

  typedef struct packed {
    nj_tcdm_addr_t addr;
    logic skip;
    nj_dma_tag_t tag;
  } rd_req_t;

  typedef struct packed {
    nj_tcdm_addr_t addr;
    nj_tcdm_data_t data;
    nj_tcdm_be_t be;
    logic end_xfer;
    nj_dma_tag_t tag;
  } wr_req_t;

  typedef struct packed {
    logic write;
    logic access;  // a TCDM request is made
    logic end_xfer;
    nj_dma_tag_t tag;
  } lane_tag_t;

  typedef struct packed {
    nj_tcdm_req_t tcdm;
    lane_tag_t tag;
  } lane_req_t;

  typedef struct packed {
    nj_tcdm_data_t data;
    logic err;
    nj_dma_tag_t tag;
  } lane_rsp_t;

  // ---------------------------------------------------------------------------------------
  // Request FIFOs
  // ---------------------------------------------------------------------------------------
  rd_req_t rd_push;
  rd_req_t rd_head;
  logic rd_head_valid;
  logic rd_pop;
  wr_req_t wr_push;
  wr_req_t wr_head;
  logic wr_head_valid;
  logic wr_pop;

  assign rd_push.addr = rd_addr_i;
  assign rd_push.skip = rd_skip_i;
  assign rd_push.tag = rd_tag_i;
  assign wr_push.addr = wr_addr_i;
  assign wr_push.data = wr_data_i;
  assign wr_push.be = wr_be_i;
  assign wr_push.end_xfer = wr_end_i;
  assign wr_push.tag = wr_tag_i;

  nj_fifo #(
      .data_t     (rd_req_t),
      .Depth      (2),
      .FallThrough(1'b0)
  ) u_rd_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(rd_valid_i),
      .push_ready_o(rd_ready_o),
      .push_data_i (rd_push),
      .pop_valid_o (rd_head_valid),
      .pop_ready_i (rd_pop),
      .pop_data_o  (rd_head),
      .count_o     ()
  );

  nj_fifo #(
      .data_t     (wr_req_t),
      .Depth      (WrDepth),
      .FallThrough(1'b0)
  ) u_wr_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(wr_valid_i),
      .push_ready_o(wr_ready_o),
      .push_data_i (wr_push),
      .pop_valid_o (wr_head_valid),
      .pop_ready_i (wr_pop),
      .pop_data_o  (wr_head),
      .count_o     ()
  );

  // ---------------------------------------------------------------------------------------
  // Read/write choice into the request register
  // ---------------------------------------------------------------------------------------
  logic [CreditWidth-1:0] credit_q;
  logic [1:0] want;
  logic [1:0] pick;
  logic pick_write;
  logic pick_valid;
  logic slice_ready;
  logic slice_in;
  lane_req_t slice_data;
  lane_req_t slice_out;
  logic slice_valid;
  logic slice_leave;

  assign want[0] = rd_head_valid && (credit_q != '0);
  assign want[1] = wr_head_valid;

  nj_rr_arbiter #(
      .NumReq(2)
  ) u_rw_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (want),
      .advance_i  (slice_in),
      .gnt_o      (pick),
      .gnt_idx_o  (pick_write),
      .gnt_valid_o(pick_valid)
  );

  assign slice_in = pick_valid && slice_ready;
  assign rd_pop = slice_in && pick[0];
  assign wr_pop = slice_in && pick[1];

  always_comb begin : proc_slice_data
    slice_data = '0;
    slice_data.tcdm.amo = TcdmAmoNone;
    if (pick_write) begin
      slice_data.tcdm.addr = wr_head.addr;
      slice_data.tcdm.we = 1'b1;
      slice_data.tcdm.be = wr_head.be;
      slice_data.tcdm.wdata = wr_head.data;
      slice_data.tag.write = 1'b1;
      slice_data.tag.access = !wr_head.end_xfer && (wr_head.be != '0) && !kill_i[wr_head.tag];
      slice_data.tag.end_xfer = wr_head.end_xfer;
      slice_data.tag.tag = wr_head.tag;
    end else begin
      slice_data.tcdm.addr = rd_head.addr;
      slice_data.tcdm.we = 1'b0;
      slice_data.tcdm.be = '1;
      slice_data.tag.write = 1'b0;
      slice_data.tag.access = !rd_head.skip && !kill_i[rd_head.tag];
      slice_data.tag.end_xfer = 1'b0;
      slice_data.tag.tag = rd_head.tag;
    end
  end

  nj_skid_buffer #(
      .data_t(lane_req_t)
  ) u_req_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (slice_in),
      .in_ready_o (slice_ready),
      .in_data_i  (slice_data),
      .out_valid_o(slice_valid),
      .out_ready_i(tcdm_gnt_i || !slice_out.tag.access),
      .out_data_o (slice_out)
  );

  assign tcdm_req_valid_o = slice_valid && slice_out.tag.access;
  assign tcdm_req_o = slice_out.tcdm;
  assign slice_leave = slice_valid && (tcdm_gnt_i || !slice_out.tag.access);

  // ---------------------------------------------------------------------------------------
  // Tag pipeline aligned with the TCDM response, response FIFO, credits
  // ---------------------------------------------------------------------------------------
  logic tag_valid_s1_q;
  logic tag_valid_s2_q;
  lane_tag_t tag_s1_q;
  lane_tag_t tag_s2_q;
  lane_rsp_t rsp_push;
  lane_rsp_t rsp_head;
  logic rsp_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_tag_valid
    if (!rst_ni) begin
      tag_valid_s1_q <= 1'b0;
      tag_valid_s2_q <= 1'b0;
    end else begin
      tag_valid_s1_q <= slice_leave;
      tag_valid_s2_q <= tag_valid_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin : proc_tag_regs
    if (slice_leave) begin
      tag_s1_q <= slice_out.tag;
    end
    if (tag_valid_s1_q) begin
      tag_s2_q <= tag_s1_q;
    end
  end

  assign rsp_push.data = tcdm_rsp_i.rdata;
  assign rsp_push.err = tag_s2_q.access && tcdm_rsp_i.err;
  assign rsp_push.tag = tag_s2_q.tag;

  // Credits guarantee room: the FIFO is never full when a response arrives.
  nj_fifo #(
      .data_t     (lane_rsp_t),
      .Depth      (RspDepth),
      .FallThrough(1'b0)
  ) u_rsp_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(tag_valid_s2_q && !tag_s2_q.write),
      .push_ready_o(),
      .push_data_i (rsp_push),
      .pop_valid_o (rsp_valid_o),
      .pop_ready_i (rsp_pop),
      .pop_data_o  (rsp_head),
      .count_o     ()
  );

  assign rsp_pop = rsp_valid_o && rsp_ready_i;
  assign rsp_data_o = rsp_head.data;
  assign rsp_err_o = rsp_head.err;
  assign rsp_tag_o = rsp_head.tag;
  assign wr_end_o = tag_valid_s2_q && tag_s2_q.write && tag_s2_q.end_xfer;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_credit
    if (!rst_ni) begin
      credit_q <= CreditWidth'(RspDepth);
    end else if (rd_pop && !rsp_pop) begin
      credit_q <= credit_q - 1'b1;
    end else if (!rd_pop && rsp_pop) begin
      credit_q <= credit_q + 1'b1;
    end
  end

  // Write responses carry nothing the DMA uses; their valid is implied by the tag pipeline.
  logic unused_rsp;
  assign unused_rsp = ^{tcdm_rsp_i.valid, tcdm_rsp_i.sc_fail};

endmodule
