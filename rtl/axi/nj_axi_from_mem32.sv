// nj_axi_from_mem32: the harts' 32-bit external ports onto one AXI4 manager port.
//
// Each request becomes a single-beat burst: ID = hart index, address aligned to 4 bytes,
// size 2, INCR; a write sends AW and W together with the 32-bit data on both halves and
// wstrb = be on the half addr[2] selects. Round-robin among harts, one arbiter for writes
// and one for reads, so a write and a read of different harts leave in the same cycle.
// Per hart up to MaxOutstanding transactions of one direction are in flight: a request
// of the other direction waits until they completed, which keeps the hart's responses in
// request order (AXI keeps order per ID and direction). B and R are always accepted (the
// counter reserves the hart's response slot); the response leaves a register one cycle
// after B or R with err for SLVERR or DECERR. Reads return the half addr[2] selects.
// Latency: request to AXI port two cycles; AXI response to hart port one cycle.
// Handshakes: mem32 valid/ready (registered ready), response valid without ready; AXI4.
module nj_axi_from_mem32 #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    localparam int unsigned NumHarts = Cfg.NumHarts
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // per-hart 32-bit external ports
    input  logic                  [NumHarts-1:0] mem_req_valid_i,
    input  nj_pkg::nj_mem32_req_t [NumHarts-1:0] mem_req_i,
    output logic                  [NumHarts-1:0] mem_req_ready_o,
    output nj_pkg::nj_mem32_rsp_t [NumHarts-1:0] mem_rsp_o,
    // AXI4 manager port
    output nj_pkg::nj_axi_req_t                  axi_req_o,
    input  nj_pkg::nj_axi_rsp_t                  axi_rsp_i
);

  import nj_pkg::*;

  localparam int unsigned MaxOutstanding = 4;
  localparam int unsigned CntWidth = $clog2(MaxOutstanding + 1);
  localparam int unsigned HartSelWidth = (NumHarts > 1) ? $clog2(NumHarts) : 1;
  localparam logic [2:0] AxiSizeWord = 3'd2;
  localparam logic [2:0] AxiProtPrivData = 3'b001;

  if (!nj_cfg_pkg::cfg_check(Cfg)) begin : gen_cfg_check
    $error("nj_axi_from_mem32: invalid configuration");
  end
  if (NumHarts > 32) begin : gen_id_check
    $error("nj_axi_from_mem32: the hart index must fit the manager's five ID bits");
  end

  typedef logic [HartSelWidth-1:0] hart_sel_t;
  typedef logic [CntWidth-1:0] cnt_t;

  logic          [NumHarts-1:0] req_valid;
  logic          [NumHarts-1:0] req_fire;
  nj_mem32_req_t [NumHarts-1:0] req;
  logic          [NumHarts-1:0] wr_req;
  logic          [NumHarts-1:0] rd_req;
  logic          [NumHarts-1:0] wr_gnt;
  logic          [NumHarts-1:0] rd_gnt;
  hart_sel_t                    wr_gnt_idx;
  hart_sel_t                    rd_gnt_idx;
  logic                         wr_gnt_valid;
  logic                         rd_gnt_valid;
  logic                         wr_accept;
  logic                         rd_accept;
  logic                         aw_slice_ready;
  logic                         w_slice_ready;
  logic                         ar_slice_ready;
  logic          [NumHarts-1:0] rsp_b_hit;
  logic          [NumHarts-1:0] rsp_r_hit;
  logic          [NumHarts-1:0] rd_half;

  // ---------------------------------------------------------------------------------------
  // Per hart: input slice, outstanding counter and direction, read half FIFO, response
  // ---------------------------------------------------------------------------------------
  for (genvar h = 0; h < NumHarts; h++) begin : gen_hart
    cnt_t cnt_q;
    logic dir_write_q;
    logic allow;
    logic issue;
    logic done;
    logic rsp_valid_q;
    logic rsp_err_q;
    logic [XLen-1:0] rsp_rdata_q;

    nj_skid_buffer #(
        .data_t(nj_mem32_req_t)
    ) u_req_in (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (mem_req_valid_i[h]),
        .in_ready_o (mem_req_ready_o[h]),
        .in_data_i  (mem_req_i[h]),
        .out_valid_o(req_valid[h]),
        .out_ready_i(req_fire[h]),
        .out_data_o (req[h])
    );

    // Same direction as the outstanding ones, and room for one more.
    assign allow = ((cnt_q == '0) || (dir_write_q == req[h].we)) &&
                   (cnt_q != cnt_t'(MaxOutstanding));
    assign wr_req[h] = req_valid[h] && allow && req[h].we;
    assign rd_req[h] = req_valid[h] && allow && !req[h].we;
    assign req_fire[h] = (wr_accept && wr_gnt[h]) || (rd_accept && rd_gnt[h]);

    assign rsp_b_hit[h] = axi_rsp_i.b_valid && (axi_rsp_i.b.id == AxiIdWidth'(h));
    assign rsp_r_hit[h] = axi_rsp_i.r_valid && (axi_rsp_i.r.id == AxiIdWidth'(h));
    assign issue = req_fire[h];
    assign done = rsp_b_hit[h] || rsp_r_hit[h];

    always_ff @(posedge clk_i or negedge rst_ni) begin : proc_cnt
      if (!rst_ni) begin
        cnt_q       <= '0;
        dir_write_q <= 1'b0;
      end else begin
        if (issue && !done) begin
          cnt_q <= cnt_q + 1'b1;
        end else if (!issue && done) begin
          cnt_q <= cnt_q - 1'b1;
        end
        if (issue) begin
          dir_write_q <= req[h].we;
        end
      end
    end

    // addr[2] of each outstanding read, in order; the counter keeps it from overflowing.
    nj_fifo #(
        .data_t     (logic),
        .Depth      (MaxOutstanding),
        .FallThrough(1'b0)
    ) u_rd_half (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (1'b0),
        .push_valid_i(rd_accept && rd_gnt[h]),
        .push_ready_o(),
        .push_data_i (req[h].addr[2]),
        .pop_valid_o (),
        .pop_ready_i (rsp_r_hit[h]),
        .pop_data_o  (rd_half[h]),
        .count_o     ()
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin : proc_rsp_valid
      if (!rst_ni) begin
        rsp_valid_q <= 1'b0;
      end else begin
        rsp_valid_q <= done;
      end
    end

    always_ff @(posedge clk_i) begin : proc_rsp_data
      if (done) begin
        rsp_err_q <= rsp_r_hit[h] ? axi_rsp_i.r.resp[1] : axi_rsp_i.b.resp[1];
      end
      if (rsp_r_hit[h]) begin
        rsp_rdata_q <= rd_half[h] ? axi_rsp_i.r.data[63:32] : axi_rsp_i.r.data[31:0];
      end
    end

    assign mem_rsp_o[h].valid = rsp_valid_q;
    assign mem_rsp_o[h].rdata = rsp_rdata_q;
    assign mem_rsp_o[h].err = rsp_err_q;
  end

  // ---------------------------------------------------------------------------------------
  // Write and read arbitration
  // ---------------------------------------------------------------------------------------
  nj_rr_arbiter #(
      .NumReq(NumHarts)
  ) u_wr_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (wr_req),
      .advance_i  (wr_accept),
      .gnt_o      (wr_gnt),
      .gnt_idx_o  (wr_gnt_idx),
      .gnt_valid_o(wr_gnt_valid)
  );

  nj_rr_arbiter #(
      .NumReq(NumHarts)
  ) u_rd_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (rd_req),
      .advance_i  (rd_accept),
      .gnt_o      (rd_gnt),
      .gnt_idx_o  (rd_gnt_idx),
      .gnt_valid_o(rd_gnt_valid)
  );

  // AW and W enter their slices together.
  assign wr_accept = wr_gnt_valid && aw_slice_ready && w_slice_ready;
  assign rd_accept = rd_gnt_valid && ar_slice_ready;

  nj_axi_ax_t wr_ax;
  nj_axi_w_t  wr_w;
  nj_axi_ax_t rd_ax;

  always_comb begin : proc_wr_beat
    wr_ax       = '0;
    wr_ax.id    = AxiIdWidth'(wr_gnt_idx);
    wr_ax.addr  = {req[wr_gnt_idx].addr[XLen-1:2], 2'b00};
    wr_ax.len   = 8'd0;
    wr_ax.size  = AxiSizeWord;
    wr_ax.burst = AxiBurstIncr;
    wr_ax.prot  = AxiProtPrivData;
    wr_w.data   = {req[wr_gnt_idx].wdata, req[wr_gnt_idx].wdata};
    wr_w.strb   = req[wr_gnt_idx].addr[2] ? {req[wr_gnt_idx].be, 4'b0000}
                                          : {4'b0000, req[wr_gnt_idx].be};
    wr_w.last   = 1'b1;
  end

  always_comb begin : proc_rd_beat
    rd_ax       = '0;
    rd_ax.id    = AxiIdWidth'(rd_gnt_idx);
    rd_ax.addr  = {req[rd_gnt_idx].addr[XLen-1:2], 2'b00};
    rd_ax.len   = 8'd0;
    rd_ax.size  = AxiSizeWord;
    rd_ax.burst = AxiBurstIncr;
    rd_ax.prot  = AxiProtPrivData;
  end

  // ---------------------------------------------------------------------------------------
  // AXI output slices; B and R are always accepted
  // ---------------------------------------------------------------------------------------
  nj_skid_buffer #(
      .data_t(nj_axi_ax_t)
  ) u_aw_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wr_gnt_valid && w_slice_ready),
      .in_ready_o (aw_slice_ready),
      .in_data_i  (wr_ax),
      .out_valid_o(axi_req_o.aw_valid),
      .out_ready_i(axi_rsp_i.aw_ready),
      .out_data_o (axi_req_o.aw)
  );

  nj_skid_buffer #(
      .data_t(nj_axi_w_t)
  ) u_w_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wr_gnt_valid && aw_slice_ready),
      .in_ready_o (w_slice_ready),
      .in_data_i  (wr_w),
      .out_valid_o(axi_req_o.w_valid),
      .out_ready_i(axi_rsp_i.w_ready),
      .out_data_o (axi_req_o.w)
  );

  nj_skid_buffer #(
      .data_t(nj_axi_ax_t)
  ) u_ar_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_gnt_valid),
      .in_ready_o (ar_slice_ready),
      .in_data_i  (rd_ax),
      .out_valid_o(axi_req_o.ar_valid),
      .out_ready_i(axi_rsp_i.ar_ready),
      .out_data_o (axi_req_o.ar)
  );

  assign axi_req_o.b_ready = 1'b1;
  assign axi_req_o.r_ready = 1'b1;

endmodule
