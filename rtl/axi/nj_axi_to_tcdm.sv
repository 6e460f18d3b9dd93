// nj_axi_to_tcdm: AXI4 subordinate onto one TCDM port.
//
// INCR, FIXED and WRAP bursts with narrow transfers (TCDM be = wstrb AND the beat's byte
// lanes; reads return the whole word). One burst generator for writes, one for reads;
// a round-robin arbiter picks one beat per cycle for the TCDM request register, so reads
// and writes run in parallel on the shared port. Credits reserve an R FIFO entry per read
// beat and a B FIFO entry per write burst before the request, as TCDM responses arrive
// exactly TcdmLatency cycles after the grant and cannot be held off. A TCDM err gives
// SLVERR on that R beat; a write burst's B is SLVERR if any of its beats erred.
// TCDM word address = beat byte address [18:3]; bits above 18 are ignored. tcdm_src_o, the
// master class for the ECC log, is stable with the request: from the interconnect's manager
// index in ID bits [7:5] (MgrFetch: instruction fetch, MgrCore: core external path, any
// other: host).
// Latency: AR to first R six cycles, single-beat AW+W to B six cycles, without conflicts.
// Throughput: one beat per cycle when granted and not back-pressured.
// Handshakes: AXI4 valid/ready (readies from slice registers); TCDM req/gnt, response
// valid without ready.
module nj_axi_to_tcdm #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    parameter int unsigned MgrFetch = 1,  // interconnect manager index of the L1 refill
    parameter int unsigned MgrCore = 2    // interconnect manager index of the cores
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // AXI4 subordinate port
    input  nj_pkg::nj_axi_req_t  axi_req_i,
    output nj_pkg::nj_axi_rsp_t  axi_rsp_o,
    // TCDM master port
    output logic                 tcdm_req_valid_o,
    output nj_pkg::nj_tcdm_req_t tcdm_req_o,
    output nj_pkg::nj_tcdm_src_e tcdm_src_o,
    input  logic                 tcdm_gnt_i,
    input  nj_pkg::nj_tcdm_rsp_t tcdm_rsp_i
);

  import nj_pkg::*;

  localparam int unsigned RDepth = 8;
  localparam int unsigned BDepth = 8;
  localparam int unsigned ByteAddrWidth = TcdmAddrWidth + 3;
  localparam int unsigned RCntWidth = $clog2(RDepth + 1);
  localparam int unsigned BCntWidth = $clog2(BDepth + 1);
  localparam int unsigned BeatRead = 0;
  localparam int unsigned BeatWrite = 1;
  localparam int unsigned MgrIdLowWidth = 5;  // ID bits below the manager index

  if (!nj_cfg_pkg::cfg_check(Cfg)) begin : gen_cfg_check
    $error("nj_axi_to_tcdm: invalid configuration");
  end
  if (TcdmLatency != 2) begin : gen_latency_check
    $error("nj_axi_to_tcdm: the response tag pipeline assumes TcdmLatency == 2");
  end

  typedef logic [AxiIdWidth-1:0] id_t;

  // The fields of AW and AR the adapter uses; lock, cache, prot and qos are not
  // interpreted and not stored.
  typedef struct packed {
    id_t                      id;
    logic [ByteAddrWidth-1:0] addr;
    logic [7:0]               len;
    logic [2:0]               size;
    nj_axi_burst_e            burst;
  } burst_t;

  // W without last: the burst generator's beat count marks the end of a burst.
  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
  } wbeat_t;


  // Tag of a TCDM beat, carried beside the fixed TCDM latency.
  typedef struct packed {
    logic write;
    logic last;
    id_t  id;
  } beat_tag_t;

  typedef struct packed {
    nj_tcdm_req_t tcdm;
    nj_tcdm_src_e src;
    beat_tag_t    tag;
  } beat_req_t;

  // Master class from the manager index the interconnect put above the manager's own ID.
  function automatic nj_tcdm_src_e id_src(logic [AxiIdWidth-MgrIdLowWidth-1:0] mgr);
    if (32'(mgr) == MgrFetch) begin
      return TcdmSrcFetch;
    end else if (32'(mgr) == MgrCore) begin
      return TcdmSrcCore;
    end
    return TcdmSrcHost;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Input register slices
  // ---------------------------------------------------------------------------------------
  burst_t aw_in;
  burst_t ar_in;
  logic   aw_valid;
  logic   aw_ready;
  burst_t aw;
  logic   ar_valid;
  logic   ar_ready;
  burst_t ar;
  logic   w_valid;
  logic   w_ready;
  wbeat_t w;

  always_comb begin : proc_burst_in
    aw_in.id    = axi_req_i.aw.id;
    aw_in.addr  = axi_req_i.aw.addr[ByteAddrWidth-1:0];
    aw_in.len   = axi_req_i.aw.len;
    aw_in.size  = axi_req_i.aw.size;
    aw_in.burst = axi_req_i.aw.burst;
    ar_in.id    = axi_req_i.ar.id;
    ar_in.addr  = axi_req_i.ar.addr[ByteAddrWidth-1:0];
    ar_in.len   = axi_req_i.ar.len;
    ar_in.size  = axi_req_i.ar.size;
    ar_in.burst = axi_req_i.ar.burst;
  end

  nj_skid_buffer #(
      .data_t(burst_t)
  ) u_aw_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (axi_req_i.aw_valid),
      .in_ready_o (axi_rsp_o.aw_ready),
      .in_data_i  (aw_in),
      .out_valid_o(aw_valid),
      .out_ready_i(aw_ready),
      .out_data_o (aw)
  );

  nj_skid_buffer #(
      .data_t(wbeat_t)
  ) u_w_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (axi_req_i.w_valid),
      .in_ready_o (axi_rsp_o.w_ready),
      .in_data_i  ({axi_req_i.w.data, axi_req_i.w.strb}),
      .out_valid_o(w_valid),
      .out_ready_i(w_ready),
      .out_data_o (w)
  );

  nj_skid_buffer #(
      .data_t(burst_t)
  ) u_ar_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (axi_req_i.ar_valid),
      .in_ready_o (axi_rsp_o.ar_ready),
      .in_data_i  (ar_in),
      .out_valid_o(ar_valid),
      .out_ready_i(ar_ready),
      .out_data_o (ar)
  );

  // ---------------------------------------------------------------------------------------
  // Burst generators
  // ---------------------------------------------------------------------------------------
  logic                     wr_beat_valid;
  logic                     wr_beat_ready;
  nj_tcdm_addr_t            wr_beat_word;
  logic [              7:0] wr_beat_lanes;
  logic                     wr_beat_last;
  id_t                      wr_beat_id;
  logic                     rd_beat_valid;
  logic                     rd_beat_ready;
  nj_tcdm_addr_t            rd_beat_word;
  logic [              7:0] rd_beat_lanes;
  logic                     rd_beat_last;
  id_t                      rd_beat_id;

  nj_axi_burst_gen #(
      .AddrWidth(ByteAddrWidth)
  ) u_wr_gen (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ax_valid_i  (aw_valid),
      .ax_ready_o  (aw_ready),
      .ax_id_i     (aw.id),
      .ax_addr_i   (aw.addr),
      .ax_len_i    (aw.len),
      .ax_size_i   (aw.size),
      .ax_burst_i  (aw.burst),
      .beat_valid_o(wr_beat_valid),
      .beat_ready_i(wr_beat_ready),
      .beat_word_o (wr_beat_word),
      .beat_lanes_o(wr_beat_lanes),
      .beat_last_o (wr_beat_last),
      .beat_id_o   (wr_beat_id)
  );

  nj_axi_burst_gen #(
      .AddrWidth(ByteAddrWidth)
  ) u_rd_gen (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ax_valid_i  (ar_valid),
      .ax_ready_o  (ar_ready),
      .ax_id_i     (ar.id),
      .ax_addr_i   (ar.addr),
      .ax_len_i    (ar.len),
      .ax_size_i   (ar.size),
      .ax_burst_i  (ar.burst),
      .beat_valid_o(rd_beat_valid),
      .beat_ready_i(rd_beat_ready),
      .beat_word_o (rd_beat_word),
      .beat_lanes_o(rd_beat_lanes),
      .beat_last_o (rd_beat_last),
      .beat_id_o   (rd_beat_id)
  );

  // ---------------------------------------------------------------------------------------
  // Beat arbitration into the TCDM request register, gated by response credits
  // ---------------------------------------------------------------------------------------
  logic [RCntWidth-1:0] r_credit_q;
  logic [RCntWidth-1:0] r_credit_d;
  logic [BCntWidth-1:0] b_credit_q;
  logic [BCntWidth-1:0] b_credit_d;
  logic [          1:0] beat_req;
  logic [          1:0] beat_gnt;
  logic                 beat_gnt_idx;
  logic                 beat_gnt_valid;
  logic                 beat_accept;
  logic                 req_slice_ready;
  beat_req_t            beat_req_data;
  beat_req_t            tcdm_beat;
  logic                 r_fire;
  logic                 b_fire;

  // A read beat needs an R entry; a write beat needs its W beat, and the last beat of a
  // write burst needs a B entry.
  assign beat_req[BeatRead] = rd_beat_valid && (r_credit_q != '0);
  assign beat_req[BeatWrite] = wr_beat_valid && w_valid && (!wr_beat_last || (b_credit_q != '0));

  nj_rr_arbiter #(
      .NumReq(2)
  ) u_beat_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (beat_req),
      .advance_i  (beat_accept),
      .gnt_o      (beat_gnt),
      .gnt_idx_o  (beat_gnt_idx),
      .gnt_valid_o(beat_gnt_valid)
  );

  assign beat_accept = beat_gnt_valid && req_slice_ready;
  assign rd_beat_ready = beat_accept && beat_gnt[BeatRead];
  assign wr_beat_ready = beat_accept && beat_gnt[BeatWrite];
  assign w_ready = wr_beat_ready;

  always_comb begin : proc_beat_req
    beat_req_data.tcdm       = '0;
    beat_req_data.tcdm.amo   = TcdmAmoNone;
    beat_req_data.tcdm.hart  = '0;
    beat_req_data.tag.write  = beat_gnt_idx;
    beat_req_data.src        = id_src(beat_gnt_idx == 1'(BeatWrite) ?
        wr_beat_id[AxiIdWidth-1:MgrIdLowWidth] : rd_beat_id[AxiIdWidth-1:MgrIdLowWidth]);
    if (beat_gnt_idx == 1'(BeatWrite)) begin
      beat_req_data.tcdm.addr  = wr_beat_word;
      beat_req_data.tcdm.we    = 1'b1;
      beat_req_data.tcdm.be    = w.strb & wr_beat_lanes;
      beat_req_data.tcdm.wdata = w.data;
      beat_req_data.tag.last   = wr_beat_last;
      beat_req_data.tag.id     = wr_beat_id;
    end else begin
      beat_req_data.tcdm.addr  = rd_beat_word;
      beat_req_data.tcdm.we    = 1'b0;
      beat_req_data.tcdm.be    = rd_beat_lanes;
      beat_req_data.tag.last   = rd_beat_last;
      beat_req_data.tag.id     = rd_beat_id;
    end
  end

  // The request leaves this register and stays stable until granted.
  nj_skid_buffer #(
      .data_t(beat_req_t)
  ) u_req_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (beat_gnt_valid),
      .in_ready_o (req_slice_ready),
      .in_data_i  (beat_req_data),
      .out_valid_o(tcdm_req_valid_o),
      .out_ready_i(tcdm_gnt_i),
      .out_data_o (tcdm_beat)
  );

  assign tcdm_req_o = tcdm_beat.tcdm;
  assign tcdm_src_o = tcdm_beat.src;

  always_comb begin : proc_credit_next
    r_credit_d = r_credit_q;
    if (rd_beat_ready && !r_fire) begin
      r_credit_d = r_credit_q - 1'b1;
    end else if (!rd_beat_ready && r_fire) begin
      r_credit_d = r_credit_q + 1'b1;
    end
    b_credit_d = b_credit_q;
    if ((wr_beat_ready && wr_beat_last) && !b_fire) begin
      b_credit_d = b_credit_q - 1'b1;
    end else if (!(wr_beat_ready && wr_beat_last) && b_fire) begin
      b_credit_d = b_credit_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Response tags: aligned with the TCDM response TcdmLatency cycles after the grant
  // ---------------------------------------------------------------------------------------
  logic      tag_valid_s1_q;
  logic      tag_valid_s2_q;
  beat_tag_t tag_s1_q;
  beat_tag_t tag_s2_q;
  logic      tcdm_fire;

  assign tcdm_fire = tcdm_req_valid_o && tcdm_gnt_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ctrl_regs
    if (!rst_ni) begin
      r_credit_q     <= RCntWidth'(RDepth);
      b_credit_q     <= BCntWidth'(BDepth);
      tag_valid_s1_q <= 1'b0;
      tag_valid_s2_q <= 1'b0;
    end else begin
      r_credit_q     <= r_credit_d;
      b_credit_q     <= b_credit_d;
      tag_valid_s1_q <= tcdm_fire;
      tag_valid_s2_q <= tag_valid_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin : proc_tag_regs
    if (tcdm_fire) begin
      tag_s1_q <= tcdm_beat.tag;
    end
    if (tag_valid_s1_q) begin
      tag_s2_q <= tag_s1_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Response buffers
  // ---------------------------------------------------------------------------------------
  logic      r_push;
  nj_axi_r_t r_push_data;
  logic      b_push;
  nj_axi_b_t b_push_data;
  logic      wr_err_q;
  logic      wr_err_d;
  logic      rsp_err;

  assign rsp_err = tcdm_rsp_i.err;
  assign r_push = tag_valid_s2_q && !tag_s2_q.write;
  assign b_push = tag_valid_s2_q && tag_s2_q.write && tag_s2_q.last;

  always_comb begin : proc_r_push_data
    r_push_data.id   = tag_s2_q.id;
    r_push_data.data = tcdm_rsp_i.rdata;
    r_push_data.resp = rsp_err ? AxiRespSlverr : AxiRespOkay;
    r_push_data.last = tag_s2_q.last;
  end

  always_comb begin : proc_b_push_data
    b_push_data.id   = tag_s2_q.id;
    b_push_data.resp = (rsp_err || wr_err_q) ? AxiRespSlverr : AxiRespOkay;
  end

  // Error of the beats of the current write burst before its last beat.
  always_comb begin : proc_wr_err_next
    wr_err_d = wr_err_q;
    if (tag_valid_s2_q && tag_s2_q.write) begin
      wr_err_d = tag_s2_q.last ? 1'b0 : (wr_err_q || rsp_err);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_wr_err_reg
    if (!rst_ni) begin
      wr_err_q <= 1'b0;
    end else begin
      wr_err_q <= wr_err_d;
    end
  end

  // Credits guarantee room: push_ready_o is high whenever a push arrives.
  nj_fifo #(
      .data_t     (nj_axi_r_t),
      .Depth      (RDepth),
      .FallThrough(1'b0)
  ) u_r_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(r_push),
      .push_ready_o(),
      .push_data_i (r_push_data),
      .pop_valid_o (axi_rsp_o.r_valid),
      .pop_ready_i (axi_req_i.r_ready),
      .pop_data_o  (axi_rsp_o.r),
      .count_o     ()
  );

  nj_fifo #(
      .data_t     (nj_axi_b_t),
      .Depth      (BDepth),
      .FallThrough(1'b0)
  ) u_b_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(b_push),
      .push_ready_o(),
      .push_data_i (b_push_data),
      .pop_valid_o (axi_rsp_o.b_valid),
      .pop_ready_i (axi_req_i.b_ready),
      .pop_data_o  (axi_rsp_o.b),
      .count_o     ()
  );

  assign r_fire = axi_rsp_o.r_valid && axi_req_i.r_ready;
  assign b_fire = axi_rsp_o.b_valid && axi_req_i.b_ready;

endmodule
