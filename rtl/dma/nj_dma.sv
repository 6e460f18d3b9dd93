// nj_dma: the cluster's DMA engine.
//
// Front end (nj_dma_front: staging registers, launch, status), the descriptor queue, the
// 3-D address generator (nj_dma_agen), AXI read and write engines behind burst splitters
// (nj_dma_burst, nj_dma_axi_rd, nj_dma_axi_wr), the byte realignment (nj_dma_realign), the
// TCDM lanes (nj_dma_tcdm), in-order completion (nj_dma_cpl) and the CDC bridge of the AXI4
// manager (nj_dma_cdc_bridge). The row fan-out (nj_dma_rows) gives each row to the
// realignment row FIFO and to the FIFOs of its direction's sides. Register slices
// (nj_skid_buffer) before and after the realignment on the AXI side end the ready chains
// there. See the DMA chapter.
// Latency: launch read about 14 cycles; first AR about 5 cycles after the launch returns;
// one slice cycle from an R beat to the realignment and one from it to the W register.
// Handshakes: nj_mem32 and AXI4 ports, TCDM req/gnt per lane; events are registers.
// Clocks and resets: clk_i and rst_ni clock and reset this module's own registers (the event
// registers take clk_evt_i); clk_front_i, clk_cdc_i, clk_tcdm_i and clk_realign_i, one port
// per block (front end, CDC bridge, TCDM lanes, realignment), are each wired only to that
// block's clock pin, and blk_rst_ni only to the four blocks' reset pins. The integrator
// ties the six clocks to the one cluster clock and both resets to the one reset; in the
// layout the block and event clock pins sit at the clock root (integration guide, block
// macros and the parent's clock tree).
module nj_dma #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    localparam int unsigned NumHarts = Cfg.NumHarts,
    localparam int unsigned Lanes = Cfg.DmaLanes,
    localparam int unsigned DataWidth = Cfg.DmaDataWidth,
    localparam int unsigned StrbWidth = Cfg.DmaDataWidth / 8
) (
    // cluster clock of this module's own registers
    input  logic                                      clk_i,
    // the same cluster clock as clk_i, one port per block (only that block's clock pin)
    input  logic                                      clk_front_i,
    input  logic                                      clk_cdc_i,
    input  logic                                      clk_tcdm_i,
    input  logic                                      clk_realign_i,
    // the same cluster clock, only the event registers' clock pins (the evt_* outputs but
    // evt_busy_o, which is the front end's)
    input  logic                                      clk_evt_i,
    // reset of this module's own registers
    input  logic                                      rst_ni,
    // the same reset, only the four blocks' reset pins
    input  logic                                      blk_rst_ni,
    input  logic                                      soc_clk_i,
    input  logic                                      soc_rst_ni,
    // host AXI4 subordinate port (DMA window)
    input  nj_pkg::nj_axi_req_t                       axi_req_i,
    output nj_pkg::nj_axi_rsp_t                       axi_rsp_o,
    // per-hart peripheral ports (DMA window)
    input  logic                   [    NumHarts-1:0] periph_req_valid_i,
    input  nj_pkg::nj_mem32_req_t  [    NumHarts-1:0] periph_req_i,
    output logic                   [    NumHarts-1:0] periph_req_ready_o,
    output nj_pkg::nj_mem32_rsp_t  [    NumHarts-1:0] periph_rsp_o,
    // TCDM master ports, one per lane
    output logic                   [       Lanes-1:0] tcdm_req_valid_o,
    output nj_pkg::nj_tcdm_req_t   [       Lanes-1:0] tcdm_req_o,
    input  logic                   [       Lanes-1:0] tcdm_gnt_i,
    input  nj_pkg::nj_tcdm_rsp_t   [       Lanes-1:0] tcdm_rsp_i,
    // power controller
    input  logic                                      launch_stop_i,
    output logic                                      idle_o,
    // events and interrupts
    output logic                   [             7:0] evt_rd_beats_o,
    output logic                   [             7:0] evt_wr_beats_o,
    output logic                                      evt_busy_o,
    output logic                                      evt_done_o,
    output logic                                      evt_err_o,
    output logic                   [    NumHarts-1:0] hart_irq_o,
    // AXI4 manager, SoC domain
    output logic                                      soc_aw_valid_o,
    input  logic                                      soc_aw_ready_i,
    output nj_dma_pkg::nj_dma_ax_t                    soc_aw_o,
    output logic                                      soc_w_valid_o,
    input  logic                                      soc_w_ready_i,
    output logic                   [   DataWidth-1:0] soc_w_data_o,
    output logic                   [   StrbWidth-1:0] soc_w_strb_o,
    output logic                                      soc_w_last_o,
    input  logic                                      soc_b_valid_i,
    output logic                                      soc_b_ready_o,
    input  nj_dma_pkg::nj_dma_b_t                     soc_b_i,
    output logic                                      soc_ar_valid_o,
    input  logic                                      soc_ar_ready_i,
    output nj_dma_pkg::nj_dma_ax_t                    soc_ar_o,
    input  logic                                      soc_r_valid_i,
    output logic                                      soc_r_ready_o,
    input  logic [nj_dma_pkg::DmaIdWidth-1:0]         soc_r_id_i,
    input  logic                   [   DataWidth-1:0] soc_r_data_i,
    input  nj_pkg::nj_axi_resp_e                      soc_r_resp_i,
    input  logic                                      soc_r_last_i
);

  import nj_dma_pkg::*;

  localparam int unsigned Bytes = DataWidth / 8;
  localparam int unsigned RealignRows = Cfg.DmaMaxReads + 4;
  localparam int unsigned SideRows = 4;

  if (!nj_cfg_pkg::cfg_check(Cfg)) begin : gen_cfg_check
    $error("nj_dma: invalid configuration record");
  end
  if ((Cfg.DmaLanes < 2) || (Cfg.DmaQueueDepth > MaxQueueDepth)) begin : gen_dma_check
    $error("nj_dma: at least two lanes and at most eight queued transfers");
  end

  // ---------------------------------------------------------------------------------------
  // Front end and queue
  // ---------------------------------------------------------------------------------------
  logic launch_valid;
  logic launch_ready;
  nj_dma_desc_t launch_desc;
  logic alloc;
  nj_dma_seq_t alloc_seq;
  logic abort;
  nj_dma_seq_t abort_seq;
  logic done_valid;
  nj_dma_seq_t done_seq;
  nj_dma_set_t done_set;
  logic done_failed;
  nj_dma_cause_e done_cause;
  logic busy;
  logic [NumTags-1:0] kill;

  nj_dma_front #(
      .Cfg(Cfg)
  ) u_front (
      .clk_i             (clk_front_i),
      .rst_ni            (blk_rst_ni),
      .axi_req_i         (axi_req_i),
      .axi_rsp_o         (axi_rsp_o),
      .periph_req_valid_i(periph_req_valid_i),
      .periph_req_i      (periph_req_i),
      .periph_req_ready_o(periph_req_ready_o),
      .periph_rsp_o      (periph_rsp_o),
      .launch_stop_i     (launch_stop_i),
      .desc_valid_o      (launch_valid),
      .desc_ready_i      (launch_ready),
      .desc_o            (launch_desc),
      .alloc_o           (alloc),
      .alloc_seq_o       (alloc_seq),
      .abort_o           (abort),
      .abort_seq_o       (abort_seq),
      .done_valid_i      (done_valid),
      .done_seq_i        (done_seq),
      .done_set_i        (done_set),
      .done_failed_i     (done_failed),
      .done_cause_i      (done_cause),
      .busy_o            (busy),
      .idle_o            (idle_o),
      .hart_irq_o        (hart_irq_o)
  );

  logic queue_valid;
  logic queue_ready;
  nj_dma_desc_t queue_desc;

  nj_fifo #(
      .data_t     (nj_dma_desc_t),
      .Depth      (Cfg.DmaQueueDepth),
      .FallThrough(1'b0)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(launch_valid),
      .push_ready_o(launch_ready),
      .push_data_i (launch_desc),
      .pop_valid_o (queue_valid),
      .pop_ready_i (queue_ready),
      .pop_data_o  (queue_desc),
      .count_o     ()
  );

  // ---------------------------------------------------------------------------------------
  // Address generator and row fan-out
  // ---------------------------------------------------------------------------------------
  logic agen_desc_ready;
  logic row_valid;
  logic row_ready;
  nj_dma_row_t row;
  logic cpl_start_ready;
  nj_dma_cpl_t cpl_start;

  nj_dma_agen u_agen (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .desc_valid_i(queue_valid && cpl_start_ready),
      .desc_ready_o(agen_desc_ready),
      .desc_i      (queue_desc),
      .kill_i      (kill),
      .row_valid_o (row_valid),
      .row_ready_i (row_ready),
      .row_o       (row)
  );

  // The completion order is the start order.
  assign queue_ready = agen_desc_ready && cpl_start_ready;
  assign cpl_start.seq = queue_desc.seq;
  assign cpl_start.set = queue_desc.set;
  assign cpl_start.to_tcdm = queue_desc.to_tcdm;

  // Row FIFOs (pop sides): realignment, AXI read, TCDM read, AXI write
  logic ra_valid;
  logic ra_ready;
  nj_dma_row_t ra_row;
  logic ard_valid;
  logic ard_ready;
  nj_dma_row_t ard_row;
  logic trd_valid;
  logic trd_ready;
  nj_dma_row_t trd_row;
  logic awr_valid;
  logic awr_ready;
  nj_dma_row_t awr_row;

  nj_dma_rows #(
      .RealignRows(RealignRows),
      .SideRows   (SideRows)
  ) u_rows (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .row_valid_i        (row_valid),
      .row_ready_o        (row_ready),
      .row_i              (row),
      .realign_row_valid_o(ra_valid),
      .realign_row_ready_i(ra_ready),
      .realign_row_o      (ra_row),
      .axi_rd_row_valid_o (ard_valid),
      .axi_rd_row_ready_i (ard_ready),
      .axi_rd_row_o       (ard_row),
      .tcdm_rd_row_valid_o(trd_valid),
      .tcdm_rd_row_ready_i(trd_ready),
      .tcdm_rd_row_o      (trd_row),
      .axi_wr_row_valid_o (awr_valid),
      .axi_wr_row_ready_i (awr_ready),
      .axi_wr_row_o       (awr_row)
  );

  // ---------------------------------------------------------------------------------------
  // AXI side: splitters, read and write engines, CDC bridge
  // ---------------------------------------------------------------------------------------
  logic rd_burst_valid;
  logic rd_burst_ready;
  nj_dma_burst_t rd_burst;
  logic wr_burst_valid;
  logic wr_burst_ready;
  nj_dma_burst_t wr_burst;

  nj_dma_burst #(
      .BeatBytes(Bytes)
  ) u_rd_burst (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .row_valid_i  (ard_valid),
      .row_ready_o  (ard_ready),
      .row_end_i    (ard_row.end_xfer),
      .row_seq_i    (ard_row.seq),
      .row_addr_i   (ard_row.src),
      .row_len_i    (ard_row.len),
      .burst_valid_o(rd_burst_valid),
      .burst_ready_i(rd_burst_ready),
      .burst_o      (rd_burst)
  );

  nj_dma_burst #(
      .BeatBytes(Bytes)
  ) u_wr_burst (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .row_valid_i  (awr_valid),
      .row_ready_o  (awr_ready),
      .row_end_i    (awr_row.end_xfer),
      .row_seq_i    (awr_row.seq),
      .row_addr_i   (awr_row.dst),
      .row_len_i    (awr_row.len),
      .burst_valid_o(wr_burst_valid),
      .burst_ready_i(wr_burst_ready),
      .burst_o      (wr_burst)
  );

  logic ar_valid;
  logic ar_ready;
  nj_dma_ax_t ar;
  logic r_valid;
  logic r_ready;
  logic [DmaIdWidth-1:0] r_id;
  logic [DataWidth-1:0] r_data;
  nj_pkg::nj_axi_resp_e r_resp;
  logic r_last;
  logic aw_valid;
  logic aw_ready;
  nj_dma_ax_t aw;
  logic w_valid;
  logic w_ready;
  logic [DataWidth-1:0] w_data;
  logic [StrbWidth-1:0] w_strb;
  logic w_last;
  logic b_valid;
  logic b_ready;
  nj_dma_b_t b;

  logic ard_beat_valid;
  logic ard_beat_ready;
  logic [DataWidth-1:0] ard_beat_data;
  logic axi_src_valid;
  logic axi_src_ready;
  logic [DataWidth-1:0] axi_src_data;
  logic dst_valid;
  logic dst_end;
  logic dst_to_tcdm;
  nj_dma_seq_t dst_seq;
  logic [31:0] dst_addr;
  logic [DataWidth-1:0] dst_data;
  logic [StrbWidth-1:0] dst_strb;
  logic axi_dst_ready;
  logic tcdm_dst_ready;
  nj_dma_err_t [2:0] err;
  logic axi_done;
  logic tcdm_done;
  logic rd_beat;
  logic wr_beat;

  nj_dma_axi_rd #(
      .DataWidth(DataWidth),
      .MaxReads (Cfg.DmaMaxReads)
  ) u_axi_rd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .burst_valid_i(rd_burst_valid),
      .burst_ready_o(rd_burst_ready),
      .burst_i      (rd_burst),
      .kill_i       (kill),
      .ar_valid_o   (ar_valid),
      .ar_ready_i   (ar_ready),
      .ar_o         (ar),
      .r_valid_i    (r_valid),
      .r_ready_o    (r_ready),
      .r_data_i     (r_data),
      .r_resp_i     (r_resp),
      .r_last_i     (r_last),
      .beat_valid_o (ard_beat_valid),
      .beat_ready_i (ard_beat_ready),
      .beat_data_o  (ard_beat_data),
      .err_o        (err[0]),
      .evt_rd_beat_o(rd_beat)
  );

  // Destination beats for the AXI side, from the realignment through a register slice: the
  // realignment's out_ready_i for them leaves the slice's ready flop, so no ready path runs
  // from the write engine's command and W state through the realignment into the lanes.
  typedef struct packed {
    logic                 end_xfer;
    logic [StrbWidth-1:0] strb;
    logic [DataWidth-1:0] data;
  } axi_dst_beat_t;

  logic axi_dst_valid;
  axi_dst_beat_t axi_dst_beat;
  logic awr_beat_valid;
  logic awr_beat_ready;
  axi_dst_beat_t awr_beat;

  assign axi_dst_valid = dst_valid && !dst_to_tcdm;
  assign axi_dst_beat.end_xfer = dst_end;
  assign axi_dst_beat.strb = dst_strb;
  assign axi_dst_beat.data = dst_data;

  nj_skid_buffer #(
      .data_t(axi_dst_beat_t)
  ) u_awr_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (axi_dst_valid),
      .in_ready_o (axi_dst_ready),
      .in_data_i  (axi_dst_beat),
      .out_valid_o(awr_beat_valid),
      .out_ready_i(awr_beat_ready),
      .out_data_o (awr_beat)
  );

  nj_dma_axi_wr #(
      .DataWidth(DataWidth),
      .MaxWrites(Cfg.DmaMaxWrites)
  ) u_axi_wr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .burst_valid_i(wr_burst_valid),
      .burst_ready_o(wr_burst_ready),
      .burst_i      (wr_burst),
      .kill_i       (kill),
      .beat_valid_i (awr_beat_valid),
      .beat_ready_o (awr_beat_ready),
      .beat_end_i   (awr_beat.end_xfer),
      .beat_data_i  (awr_beat.data),
      .beat_strb_i  (awr_beat.strb),
      .aw_valid_o   (aw_valid),
      .aw_ready_i   (aw_ready),
      .aw_o         (aw),
      .w_valid_o    (w_valid),
      .w_ready_i    (w_ready),
      .w_data_o     (w_data),
      .w_strb_o     (w_strb),
      .w_last_o     (w_last),
      .b_valid_i    (b_valid),
      .b_ready_o    (b_ready),
      .b_i          (b),
      .xfer_done_o  (axi_done),
      .err_o        (err[1]),
      .evt_wr_beat_o(wr_beat)
  );

  nj_dma_cdc_bridge #(
      .DataWidth(DataWidth),
      .Depth    (8),
      .RDepth   (16)
  ) u_cdc_bridge (
      .clk_i         (clk_cdc_i),
      .rst_ni        (blk_rst_ni),
      .aw_valid_i    (aw_valid),
      .aw_ready_o    (aw_ready),
      .aw_i          (aw),
      .w_valid_i     (w_valid),
      .w_ready_o     (w_ready),
      .w_data_i      (w_data),
      .w_strb_i      (w_strb),
      .w_last_i      (w_last),
      .b_valid_o     (b_valid),
      .b_ready_i     (b_ready),
      .b_o           (b),
      .ar_valid_i    (ar_valid),
      .ar_ready_o    (ar_ready),
      .ar_i          (ar),
      .r_valid_o     (r_valid),
      .r_ready_i     (r_ready),
      .r_id_o        (r_id),
      .r_data_o      (r_data),
      .r_resp_o      (r_resp),
      .r_last_o      (r_last),
      .soc_clk_i     (soc_clk_i),
      .soc_rst_ni    (soc_rst_ni),
      .soc_aw_valid_o(soc_aw_valid_o),
      .soc_aw_ready_i(soc_aw_ready_i),
      .soc_aw_o      (soc_aw_o),
      .soc_w_valid_o (soc_w_valid_o),
      .soc_w_ready_i (soc_w_ready_i),
      .soc_w_data_o  (soc_w_data_o),
      .soc_w_strb_o  (soc_w_strb_o),
      .soc_w_last_o  (soc_w_last_o),
      .soc_b_valid_i (soc_b_valid_i),
      .soc_b_ready_o (soc_b_ready_o),
      .soc_b_i       (soc_b_i),
      .soc_ar_valid_o(soc_ar_valid_o),
      .soc_ar_ready_i(soc_ar_ready_i),
      .soc_ar_o      (soc_ar_o),
      .soc_r_valid_i (soc_r_valid_i),
      .soc_r_ready_o (soc_r_ready_o),
      .soc_r_id_i    (soc_r_id_i),
      .soc_r_data_i  (soc_r_data_i),
      .soc_r_resp_i  (soc_r_resp_i),
      .soc_r_last_i  (soc_r_last_i)
  );

  // The read engine's source beats reach the realignment through a register slice: its
  // ready to the read engine (and so the bridge's r_ready_i) leaves a flop, and the
  // realignment's axi_ready_o ends at the slice, so no ready path runs from the destinations
  // through the realignment into the bridge. Full throughput, one cycle of latency.
  nj_skid_buffer #(
      .data_t(logic [DataWidth-1:0])
  ) u_ard_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ard_beat_valid),
      .in_ready_o (ard_beat_ready),
      .in_data_i  (ard_beat_data),
      .out_valid_o(axi_src_valid),
      .out_ready_i(axi_src_ready),
      .out_data_o (axi_src_data)
  );

  // ---------------------------------------------------------------------------------------
  // Realignment and TCDM lanes
  // ---------------------------------------------------------------------------------------
  logic tcdm_src_valid;
  logic tcdm_src_ready;
  logic [DataWidth-1:0] tcdm_src_data;
  logic dst_ready;

  nj_dma_realign #(
      .DataWidth(DataWidth)
  ) u_realign (
      .clk_i        (clk_realign_i),
      .rst_ni       (blk_rst_ni),
      .row_valid_i  (ra_valid),
      .row_ready_o  (ra_ready),
      .row_i        (ra_row),
      .axi_valid_i  (axi_src_valid),
      .axi_ready_o  (axi_src_ready),
      .axi_data_i   (axi_src_data),
      .tcdm_valid_i (tcdm_src_valid),
      .tcdm_ready_o (tcdm_src_ready),
      .tcdm_data_i  (tcdm_src_data),
      .out_valid_o  (dst_valid),
      .out_ready_i  (dst_ready),
      .out_end_o    (dst_end),
      .out_to_tcdm_o(dst_to_tcdm),
      .out_seq_o    (dst_seq),
      .out_addr_o   (dst_addr),
      .out_data_o   (dst_data),
      .out_strb_o   (dst_strb)
  );

  assign dst_ready = dst_to_tcdm ? tcdm_dst_ready : axi_dst_ready;

  nj_dma_tcdm #(
      .Lanes(Lanes)
  ) u_tcdm (
      .clk_i           (clk_tcdm_i),
      .rst_ni          (blk_rst_ni),
      .row_valid_i     (trd_valid),
      .row_ready_o     (trd_ready),
      .row_i           (trd_row),
      .src_valid_o     (tcdm_src_valid),
      .src_ready_i     (tcdm_src_ready),
      .src_data_o      (tcdm_src_data),
      .dst_valid_i     (dst_valid && dst_to_tcdm),
      .dst_ready_o     (tcdm_dst_ready),
      .dst_end_i       (dst_end),
      .dst_seq_i       (dst_seq),
      .dst_addr_i      (dst_addr),
      .dst_data_i      (dst_data),
      .dst_strb_i      (dst_strb),
      .kill_i          (kill),
      .xfer_done_o     (tcdm_done),
      .err_o           (err[2]),
      .tcdm_req_valid_o(tcdm_req_valid_o),
      .tcdm_req_o      (tcdm_req_o),
      .tcdm_gnt_i      (tcdm_gnt_i),
      .tcdm_rsp_i      (tcdm_rsp_i)
  );

  // ---------------------------------------------------------------------------------------
  // Completion and events
  // ---------------------------------------------------------------------------------------
  nj_dma_cpl #(
      .QueueDepth(Cfg.DmaQueueDepth),
      .NumErr    (3)
  ) u_cpl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_valid_i(queue_valid && agen_desc_ready),
      .start_ready_o(cpl_start_ready),
      .start_i      (cpl_start),
      .axi_done_i   (axi_done),
      .tcdm_done_i  (tcdm_done),
      .err_i        (err),
      .abort_i      (abort),
      .abort_seq_i  (abort_seq),
      .alloc_i      (alloc),
      .alloc_seq_i  (alloc_seq),
      .kill_o       (kill),
      .done_valid_o (done_valid),
      .done_seq_o   (done_seq),
      .done_set_o   (done_set),
      .done_failed_o(done_failed),
      .done_cause_o (done_cause)
  );

  logic rd_beat_q;
  logic wr_beat_q;
  logic done_q;
  logic err_q;

  // The event registers are the parent's own outputs: clocked from clk_evt_i, at the clock
  // root in the layout, so their outputs leave within a register output's budget.
  always_ff @(posedge clk_evt_i or negedge rst_ni) begin : proc_evt_regs
    if (!rst_ni) begin
      rd_beat_q <= 1'b0;
      wr_beat_q <= 1'b0;
      done_q    <= 1'b0;
      err_q     <= 1'b0;
    end else begin
      rd_beat_q <= rd_beat;
      wr_beat_q <= wr_beat;
      done_q    <= done_valid;
      err_q     <= done_valid && done_failed;
    end
  end

  assign evt_rd_beats_o = 8'(rd_beat_q);
  assign evt_wr_beats_o = 8'(wr_beat_q);
  assign evt_busy_o = busy;
  assign evt_done_o = done_q;
  assign evt_err_o = err_q;

  // The read engine frames bursts by its command FIFO; R IDs are always 0. Each side's row
  // FIFO carries the whole row; a splitter uses its own side's address.
  logic unused_fields;
  assign unused_fields = ^{r_id, ard_row.dst, ard_row.end_xfer, ard_row.to_tcdm, awr_row.src,
                          awr_row.to_tcdm};

endmodule
