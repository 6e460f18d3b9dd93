// nj_dma_lane: one 64-bit TCDM lane of the DMA engine.
//
// A read request FIFO and a write request FIFO share the lane's TCDM master port,
// alternating when both have work. An access leaves the request register (nj_skid_buffer)
// and stays stable until granted. A word without bytes of the transfer, a write with no
// byte enable, an end token and any word of a killed transfer make no request: they pass
// through the request register and the tag pipeline, so responses stay in order. Reads are
// requested only with a credit (a free response entry), as TCDM responses arrive exactly
// TcdmLatency cycles after the grant. A write end token returns on wr_end_o after every
// earlier write response of the lane. err of a read response is kept only for a word that
// was accessed. tcdm_req_valid_o, the response head (rsp_*_o) and wr_end_o are registers;
// the *_next_o outputs give the values of rsp_valid_o, wr_ready_o and wr_end_o in the next
// cycle, so the parent can register its AND over the lanes without a cycle of delay.
// Latency: request register one cycle after the push; response two cycles after the grant,
// at the response head one cycle later. Handshakes: FIFO pushes and the response pop are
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
    output logic                                     rsp_valid_next_o,
    input  logic                                     rsp_ready_i,
    output nj_pkg::nj_tcdm_data_t                    rsp_data_o,
    output logic                                     rsp_err_o,
    output nj_dma_pkg::nj_dma_tag_t                  rsp_tag_o,
    // write requests and end tokens
    input  logic                                     wr_valid_i,
    output logic                                     wr_ready_o,
    output logic                                     wr_ready_next_o,
    input  nj_pkg::nj_tcdm_addr_t                    wr_addr_i,
    input  nj_pkg::nj_tcdm_data_t                    wr_data_i,
    input  nj_pkg::nj_tcdm_be_t                      wr_be_i,
    input  logic                                     wr_end_i,
    input  nj_dma_pkg::nj_dma_tag_t                  wr_tag_i,
    output logic                                     wr_end_o,
    output logic                                     wr_end_next_o,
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
  localparam int unsigned WrCountWidth = $clog2(WrDepth + 1);
  localparam logic [WrCountWidth-1:0] WrFullCount = WrCountWidth'(WrDepth);

  if (TcdmLatency != 2) begin : gen_latency_check
    $error("nj_dma_lane: the tag pipeline assumes TcdmLatency == 2");
  end

  if (RspDepth < 2) begin : gen_rsp_depth_check
    $error("nj_dma_lane: RspDepth must be at least 2 (head register and response FIFO)");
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
    logic err;  // the TCDM's err, unmasked: rsp_err_o masks it with access
    logic access;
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
  logic wr_push_fire;
  logic [WrCountWidth-1:0] wr_count;
  logic [WrCountWidth-1:0] wr_count_next;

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
      .count_o     (wr_count)
  );

  // The write FIFO's fill level after this cycle, for the parent's registered ready.
  assign wr_push_fire = wr_valid_i && wr_ready_o;
  always_comb begin : proc_wr_count_next
    wr_count_next = wr_count;
    if (wr_push_fire && !wr_pop) begin
      wr_count_next = wr_count + 1'b1;
    end else if (!wr_push_fire && wr_pop) begin
      wr_count_next = wr_count - 1'b1;
    end
  end
  assign wr_ready_next_o = (wr_count_next != WrFullCount);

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

  assign tcdm_req_o = slice_out.tcdm;
  assign slice_leave = slice_valid && (tcdm_gnt_i || !slice_out.tag.access);

  // tcdm_req_valid_o is a register loaded with the request register's next valid and
  // access bit, following nj_skid_buffer: its output register loads when empty or left,
  // from the skid entry (held while in_ready_o is low) before the input; an input taken
  // while the output stays is caught in the skid entry.
  logic req_skid_valid;
  logic req_out_load;
  logic req_skid_load;
  logic req_skid_access_q;
  logic req_valid_q;
  logic req_valid_d;

  assign req_skid_valid = !slice_ready;
  assign req_out_load = (slice_leave || !slice_valid) && (req_skid_valid || slice_in);
  assign req_skid_load = slice_in && slice_valid && !slice_leave;

  always_comb begin : proc_req_valid_next
    req_valid_d = req_valid_q;
    if (req_out_load) begin
      req_valid_d = req_skid_valid ? req_skid_access_q : slice_data.tag.access;
    end else if (slice_leave) begin
      req_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_req_valid
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= req_valid_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_req_skid_access
    if (!rst_ni) begin
      req_skid_access_q <= 1'b0;
    end else if (req_skid_load) begin
      req_skid_access_q <= slice_data.tag.access;
    end
  end

  assign tcdm_req_valid_o = req_valid_q;

  // ---------------------------------------------------------------------------------------
  // Tag pipeline aligned with the TCDM response, response head and FIFO, credits
  // ---------------------------------------------------------------------------------------
  logic tag_valid_s1_q;
  logic tag_valid_s2_q;
  lane_tag_t tag_s1_q;
  lane_tag_t tag_s2_q;
  logic wr_end_q;
  logic wr_end_d;
  lane_rsp_t rsp_push;
  logic rsp_push_valid;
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

  // An end token returns in the cycle its entry is in stage 2, from a register loaded in
  // stage 1.
  assign wr_end_d = tag_valid_s1_q && tag_s1_q.write && tag_s1_q.end_xfer;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_wr_end
    if (!rst_ni) begin
      wr_end_q <= 1'b0;
    end else begin
      wr_end_q <= wr_end_d;
    end
  end

  assign wr_end_o = wr_end_q;
  assign wr_end_next_o = wr_end_d;

  assign rsp_push.data = tcdm_rsp_i.rdata;
  assign rsp_push.err = tcdm_rsp_i.err;
  assign rsp_push.access = tag_s2_q.access;
  assign rsp_push.tag = tag_s2_q.tag;
  assign rsp_push_valid = tag_valid_s2_q && !tag_s2_q.write;

  // The oldest response sits in a head register, the younger ones in a FIFO of
  // RspDepth - 1 entries behind it (RspDepth in all). A response goes to the head when the
  // FIFO is empty and the head is empty or popped, otherwise to the FIFO; a pop refills
  // the head from the FIFO. A response thus reaches the head one cycle after its push, as
  // in a single FIFO without fall-through. Credits guarantee room for every response. The
  // response enters with the TCDM's err unmasked and the access bit beside it, and the
  // TCDM's late response data passes one select only: the mask is applied at the head.
  lane_rsp_t rsp_head_q;
  lane_rsp_t rsp_head_d;
  logic rsp_head_valid_q;
  logic rsp_head_valid_d;
  logic rsp_head_load;
  logic rsp_push_head;
  logic rsp_fifo_push;
  logic rsp_fifo_ready;
  logic rsp_fifo_valid;
  logic rsp_fifo_pop;
  lane_rsp_t rsp_fifo_head;
  logic rsp_push_ready;

  assign rsp_pop = rsp_head_valid_q && rsp_ready_i;
  assign rsp_push_head = rsp_push_valid && !rsp_fifo_valid && (!rsp_head_valid_q || rsp_pop);
  assign rsp_fifo_push = rsp_push_valid && !rsp_push_head;
  assign rsp_fifo_pop = rsp_pop && rsp_fifo_valid;
  assign rsp_head_load = rsp_push_head || rsp_fifo_pop;
  // Room for a response: the head is free (then the FIFO is empty) or the FIFO has room.
  assign rsp_push_ready = !rsp_head_valid_q || rsp_fifo_ready;

  nj_fifo #(
      .data_t     (lane_rsp_t),
      .Depth      (RspDepth - 1),
      .FallThrough(1'b0)
  ) u_rsp_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(rsp_fifo_push),
      .push_ready_o(rsp_fifo_ready),
      .push_data_i (rsp_push),
      .pop_valid_o (rsp_fifo_valid),
      .pop_ready_i (rsp_fifo_pop),
      .pop_data_o  (rsp_fifo_head),
      .count_o     ()
  );

  always_comb begin : proc_rsp_head_next
    rsp_head_valid_d = rsp_head_valid_q;
    if (rsp_head_load) begin
      rsp_head_valid_d = 1'b1;
    end else if (rsp_pop) begin
      rsp_head_valid_d = 1'b0;
    end
    rsp_head_d = rsp_push_head ? rsp_push : rsp_fifo_head;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_rsp_head_valid
    if (!rst_ni) begin
      rsp_head_valid_q <= 1'b0;
    end else begin
      rsp_head_valid_q <= rsp_head_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin : proc_rsp_head
    if (rsp_head_load) begin
      rsp_head_q <= rsp_head_d;
    end
  end

  assign rsp_valid_o = rsp_head_valid_q;
  assign rsp_valid_next_o = rsp_head_valid_d;
  assign rsp_data_o = rsp_head_q.data;
  assign rsp_err_o = rsp_head_q.err && rsp_head_q.access;
  assign rsp_tag_o = rsp_head_q.tag;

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
  // rsp_push_ready and tag_s2_q.end_xfer (wr_end_q is loaded from stage 1) are read by the
  // bound checkers only.
  logic unused_rsp;
  assign unused_rsp = ^{tcdm_rsp_i.valid, tcdm_rsp_i.sc_fail, rsp_push_ready, tag_s2_q.end_xfer};

endmodule
