// nj_core_complex: one hart of the cluster.
//
// nj_core (gated core clock), nj_l0, nj_fpss (nj_fpu inside on the gated FPU clock),
// Cfg.NumStreams x nj_stream (gated stream clock), the data-port mux (core LSU and FP LSU onto
// TCDM port 0, responses routed by a record of grants), the stream configuration demux,
// interrupt-line formation, clock-gate enables (levels from ungated logic), the wrapping
// credit and CAQ-retirement counts read by the gated core, performance events, hart status and
// mie.MTIE for the control block's least mtimecmp, and the hart's debug port (levels from the
// debug module; a halt request opens the core clock). TCDM ports: 0 data port, 1 + s stream s.
// Latency: pass-through except the registered performance events, hart status and mie.MTIE
// (one cycle).
module nj_core_complex #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    parameter int unsigned HartIdx = 0,
    localparam int unsigned S = Cfg.NumStreams
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            test_en_i,
    input  logic [31:0]                     hart_id_i,
    // control block
    input  nj_pkg::nj_hart_ctrl_t           hart_ctrl_i,
    output nj_pkg::nj_hart_status_t         hart_status_o,
    output nj_pkg::nj_perf_event_t          perf_o,
    input  logic [63:0]                     mtime_i,
    output logic                            mtie_o,        // mie.MTIE (registered)
    // debug module
    input  nj_pkg::nj_dbg_req_t             dbg_req_i,
    output nj_pkg::nj_dbg_rsp_t             dbg_rsp_o,
    // L1 instruction cache
    output logic                            l1_req_valid_o,
    output nj_pkg::nj_l1_req_t              l1_req_o,
    input  logic                            l1_req_ready_i,
    input  nj_pkg::nj_l1_rsp_t              l1_rsp_i,
    output logic                            l1_flush_req_o,
    input  logic                            l1_flush_ack_i,
    // TCDM ports: 0 data, 1 + s stream s
    output logic [S:0]                      tcdm_req_valid_o,
    output nj_pkg::nj_tcdm_req_t [S:0]      tcdm_req_o,
    input  logic [S:0]                      tcdm_gnt_i,
    input  nj_pkg::nj_tcdm_rsp_t [S:0]      tcdm_rsp_i,
    // peripheral port
    output logic                            periph_req_valid_o,
    output nj_pkg::nj_mem32_req_t           periph_req_o,
    input  logic                            periph_req_ready_i,
    input  nj_pkg::nj_mem32_rsp_t           periph_rsp_i,
    // external path
    output logic                            ext_req_valid_o,
    output nj_pkg::nj_mem32_req_t           ext_req_o,
    input  logic                            ext_req_ready_i,
    input  nj_pkg::nj_mem32_rsp_t           ext_rsp_i,
    // commit trace
    output nj_pkg::nj_trace_int_t           trace_int_o,
    output nj_pkg::nj_trace_int_wb_t        trace_int_wb_o,
    output nj_pkg::nj_trace_fp_issue_t      trace_fp_issue_o,
    output nj_pkg::nj_trace_fp_wb_t         trace_fp_wb_o
);

  import nj_pkg::*;

  localparam logic [2:0] HartIdxBits = 3'(HartIdx);
  localparam int unsigned CreditCntWidth = $clog2(Cfg.OffloadDepth) + 1;

  if (!nj_cfg_pkg::cfg_check(Cfg)) begin : gen_cfg_check
    $error("nj_core_complex: invalid configuration");
  end
  if (HartIdx >= Cfg.NumHarts) begin : gen_hart_check
    $error("nj_core_complex: HartIdx must be below NumHarts");
  end

  // Clocks.
  logic                  clk_core;
  logic                  clk_fpu;
  logic                  clk_stream;
  logic                  core_clk_en;
  logic                  fpu_clk_en;
  logic                  stream_clk_en;
  logic                  core_gate_en;
  logic                  fpu_gate_en;
  logic                  stream_gate_en;
  // Core.
  nj_irq_t               irq;
  nj_irq_t               irq_enable;
  logic                  core_sleep;
  nj_hart_status_t       core_status;
  nj_fetch_req_t         fetch_req;
  nj_fetch_req_t         l0_fetch_req;
  nj_fetch_rsp_t         fetch_rsp;
  logic                  fetch_flush;
  logic                  fetch_flush_done;
  logic                  core_dreq_valid;
  nj_tcdm_req_t          core_dreq;
  nj_tcdm_req_t          core_dreq_hart;
  logic                  core_dgnt;
  nj_tcdm_rsp_t          core_drsp;
  logic                  core_offload_valid;
  nj_offload_req_t       offload_req;
  logic                  core_sync_ready;
  logic                  core_scfg_valid;
  nj_scfg_req_t          scfg_req;
  logic                  scfg_ready;
  nj_scfg_rsp_t          scfg_rsp;
  nj_perf_event_t        core_perf;
  logic                  l0_miss;
  nj_dbg_rsp_t           core_dbg_rsp;
  nj_fp_dbg_req_t        fp_dbg_req;
  logic [63:0]           fp_dbg_rdata;
  logic                  frep_active;
  logic                  fpss_dbg_abort;
  // FP subsystem.
  logic                  offload_valid;
  logic                  fpss_credit;
  logic                  sync_valid;
  nj_sync_rsp_t          sync_rsp;
  logic                  sync_ready;
  logic                  fpss_idle;
  logic                  streams_drained;
  logic                  fpss_caq_pop;
  logic [CaqCntWidth-1:0] caq_discard_cnt;
  logic [CaqCntWidth-1:0] caq_pop_cnt_q;
  logic [CaqCntWidth-1:0] caq_retire_cnt;
  logic [CreditCntWidth-1:0] credit_cnt_q;
  logic                  fpss_bus_err;
  logic                  fp_dreq_valid;
  nj_tcdm_req_t          fp_dreq;
  logic                  fp_dgnt;
  nj_tcdm_rsp_t          fp_drsp;
  logic                  fpss_stream_clk_en;
  logic                  perf_fpu_busy;
  logic                  perf_stream_stall;
  logic [1:0]            dport_sel;
  logic [8:0]            unused_core_bits;
  // Streams.
  logic [S-1:0]          strm_rd_valid;
  logic [S-1:0][63:0]    strm_rd_data;
  logic [S-1:0]          strm_rd_err;
  logic [S-1:0]          strm_rd_pop;
  logic [S-1:0]          strm_wr_ready;
  logic [S-1:0]          strm_wr_reserve;
  logic [S-1:0]          strm_wr_push;
  logic [S-1:0][63:0]    strm_wr_data;
  logic [S-1:0]          strm_drained;
  logic [S-1:0]          strm_wr_err;
  logic [S-1:0]          strm_active;
  // Stream TCDM masters before the port muxes: own port and index fetches on the partner's.
  logic [S-1:0]          strm_req_valid;
  nj_tcdm_req_t [S-1:0]  strm_req;
  logic [S-1:0]          strm_gnt;
  nj_tcdm_rsp_t [S-1:0]  strm_rsp;
  logic [S-1:0]          strm_lend_req_valid;
  nj_tcdm_req_t [S-1:0]  strm_lend_req;
  logic [S-1:0]          strm_lend_gnt;
  nj_tcdm_rsp_t [S-1:0]  strm_lend_rsp;
  logic [S-1:0]          strm_lend_ok;
  logic [S-1:0]          strm_port_busy;
  logic                  strm_flush;
  logic                  scfg_valid;
  logic [S-1:0]          strm_scfg_valid;
  logic [S-1:0]          strm_scfg_ready;
  nj_scfg_rsp_t [S-1:0]  strm_scfg_rsp;
  // Status.
  nj_perf_event_t        perf_q;
  nj_hart_status_t       status_q;
  logic                  mtie_q;

  // -------------------------------------------------------------------------------------
  // Interrupt lines (levels from the control block and the FP subsystem registers).
  // -------------------------------------------------------------------------------------
  always_comb begin : proc_irq
    irq = '0;
    irq[IrqMsi] = hart_ctrl_i.msip;
    irq[IrqMti] = hart_ctrl_i.mtip;
    irq[IrqMei] = hart_ctrl_i.meip;
    irq[IrqFpIdle] = fpss_idle;
    irq[IrqBusErr] = fpss_bus_err;
    irq[IrqDma] = hart_ctrl_i.dma_irq;
    irq[IrqWake] = hart_ctrl_i.wake_irq;
  end

  // -------------------------------------------------------------------------------------
  // Clock gates. Enables are levels of registers: the core runs unless parked or asleep
  // with no enabled interrupt pending (an interrupt in the cycle the gate closes is a level
  // and reopens it in the next cycle); the FPU while S1 or the FPU holds an operation; the
  // streams while a unit is active, stream semantics are enabled, a flush is pending, or
  // the core presents a configuration access.
  // -------------------------------------------------------------------------------------
  // Debug: a halt request opens the gate (levels from the debug module's registers) and a
  // halted core keeps it open; a hart the debugger took out of park runs without run.
  assign core_clk_en = ((hart_ctrl_i.run || !core_status.parked) &&
                        !(core_sleep && ((irq & irq_enable) == '0))) ||
                       dbg_req_i.haltreq || core_dbg_rsp.halted;
  assign stream_clk_en = (|strm_active) || fpss_stream_clk_en || scfg_valid;

  // Every gate is open while reset is asserted, so each flop behind it sees clock edges
  // during reset and is reset without test mode (a flop whose reset input is already low
  // when simulation starts sees no falling edge of it). The latch of the gate keeps the
  // gated clock glitch-free when reset changes asynchronously.
  assign core_gate_en = core_clk_en || !rst_ni;
  assign fpu_gate_en = fpu_clk_en || !rst_ni;
  assign stream_gate_en = stream_clk_en || !rst_ni;

  nj_tech_clk_gate u_core_clk_gate (
      .clk_i    (clk_i),
      .en_i     (core_gate_en),
      .test_en_i(test_en_i),
      .clk_o    (clk_core)
  );

  nj_tech_clk_gate u_fpu_clk_gate (
      .clk_i    (clk_i),
      .en_i     (fpu_gate_en),
      .test_en_i(test_en_i),
      .clk_o    (clk_fpu)
  );

  nj_tech_clk_gate u_stream_clk_gate (
      .clk_i    (clk_i),
      .en_i     (stream_gate_en),
      .test_en_i(test_en_i),
      .clk_o    (clk_stream)
  );

  // -------------------------------------------------------------------------------------
  // Integer core and L0.
  // -------------------------------------------------------------------------------------
  nj_core #(
      .Cfg(Cfg)
  ) u_core (
      .clk_i             (clk_core),
      .rst_ni            (rst_ni),
      .hart_id_i         (hart_id_i),
      .hart_ctrl_i       (hart_ctrl_i),
      .irq_i             (irq),
      .irq_enable_o      (irq_enable),
      .mtime_i           (mtime_i),
      .dbg_req_i         (dbg_req_i),
      .dbg_rsp_o         (core_dbg_rsp),
      .fp_dbg_req_o      (fp_dbg_req),
      .fp_dbg_rdata_i    (fp_dbg_rdata),
      .frep_active_i     (frep_active),
      .fpss_dbg_abort_o  (fpss_dbg_abort),
      .sleep_o           (core_sleep),
      .status_o          (core_status),
      .fetch_req_o       (fetch_req),
      .fetch_rsp_i       (fetch_rsp),
      .fetch_flush_o     (fetch_flush),
      .fetch_flush_done_i(fetch_flush_done),
      .tcdm_req_valid_o  (core_dreq_valid),
      .tcdm_req_o        (core_dreq),
      .tcdm_gnt_i        (core_dgnt),
      .tcdm_rsp_i        (core_drsp),
      .periph_req_valid_o(periph_req_valid_o),
      .periph_req_o      (periph_req_o),
      .periph_req_ready_i(periph_req_ready_i),
      .periph_rsp_i      (periph_rsp_i),
      .ext_req_valid_o   (ext_req_valid_o),
      .ext_req_o         (ext_req_o),
      .ext_req_ready_i   (ext_req_ready_i),
      .ext_rsp_i         (ext_rsp_i),
      .offload_valid_o   (core_offload_valid),
      .offload_req_o     (offload_req),
      .offload_credit_cnt_i(credit_cnt_q),
      .sync_valid_i      (sync_valid),
      .sync_rsp_i        (sync_rsp),
      .sync_ready_o      (core_sync_ready),
      .fpss_idle_i       (fpss_idle),
      .streams_drained_i (streams_drained),
      .caq_retire_cnt_i  (caq_retire_cnt),
      .scfg_valid_o      (core_scfg_valid),
      .scfg_req_o        (scfg_req),
      .scfg_ready_i      (scfg_ready),
      .scfg_rsp_i        (scfg_rsp),
      .perf_o            (core_perf),
      .trace_int_o       (trace_int_o),
      .trace_int_wb_o    (trace_int_wb_o)
  );

  // The L0 (ungated clock) looks up nothing while the core sleeps (core_sleep, the core's
  // sleep register): a sleeping hart's L0 then starts no demand or prefetch request, so the
  // hart's status can report its fetch idle once the L1 is idle (power chapter, hart
  // status). The gate is a register and one AND, so the L0's fetch request stays a register
  // output at its partition budget; in the cycle an interrupt wakes the core the L0 sees no
  // request, and the core's fetch stage waits that cycle as on a miss.
  always_comb begin : proc_l0_fetch_req
    l0_fetch_req       = fetch_req;
    l0_fetch_req.valid = fetch_req.valid && !core_sleep;
  end

  nj_l0 #(
      .Cfg(Cfg)
  ) u_l0 (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .fetch_req_i   (l0_fetch_req),
      .fetch_rsp_o   (fetch_rsp),
      .flush_i       (fetch_flush),
      .flush_done_o  (fetch_flush_done),
      .l1_req_valid_o(l1_req_valid_o),
      .l1_req_o      (l1_req_o),
      .l1_req_ready_i(l1_req_ready_i),
      .l1_rsp_i      (l1_rsp_i),
      .l1_flush_req_o(l1_flush_req_o),
      .l1_flush_ack_i(l1_flush_ack_i),
      .l0_miss_o     (l0_miss)
  );

  // Handshakes out of the gated core count only in cycles where its clock runs, so a
  // register held while the clock is stopped is never taken twice.
  assign offload_valid = core_offload_valid && core_clk_en;
  assign sync_ready = core_sync_ready && core_clk_en;
  assign scfg_valid = core_scfg_valid && core_clk_en;

  // Credits and CAQ retirements reach the gated core as levels: wrapping counts kept here in
  // the ungated domain, advanced by the FP subsystem's pulses (and its count of discarded FP
  // memory accesses). The core compares them with its own counts of offloads and CAQ pushes
  // whenever its clock runs, so nothing returned while its clock is stopped is lost.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_count_regs
    if (!rst_ni) begin
      credit_cnt_q <= '0;
      caq_pop_cnt_q <= '0;
    end else begin
      credit_cnt_q <= credit_cnt_q + CreditCntWidth'(fpss_credit);
      caq_pop_cnt_q <= caq_pop_cnt_q + CaqCntWidth'(fpss_caq_pop);
    end
  end

  assign caq_retire_cnt = caq_pop_cnt_q + caq_discard_cnt;

  // -------------------------------------------------------------------------------------
  // FP subsystem.
  // -------------------------------------------------------------------------------------
  nj_fpss #(
      .Cfg(Cfg)
  ) u_fpss (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clk_fpu_i          (clk_fpu),
      .fpu_clk_en_o       (fpu_clk_en),
      .hart_idx_i         (HartIdxBits),
      .offload_valid_i    (offload_valid),
      .offload_req_i      (offload_req),
      .offload_credit_o   (fpss_credit),
      .sync_valid_o       (sync_valid),
      .sync_rsp_o         (sync_rsp),
      .sync_ready_i       (sync_ready),
      .fpss_idle_o        (fpss_idle),
      .streams_drained_o  (streams_drained),
      .caq_pop_o          (fpss_caq_pop),
      .caq_discard_cnt_o  (caq_discard_cnt),
      .bus_err_o          (fpss_bus_err),
      .dbg_abort_i        (fpss_dbg_abort),
      .frep_active_o      (frep_active),
      .dbg_fp_req_i       (fp_dbg_req),
      .dbg_fp_rdata_o     (fp_dbg_rdata),
      .tcdm_req_valid_o   (fp_dreq_valid),
      .tcdm_req_o         (fp_dreq),
      .tcdm_gnt_i         (fp_dgnt),
      .tcdm_rsp_i         (fp_drsp),
      .strm_rd_valid_i    (strm_rd_valid),
      .strm_rd_data_i     (strm_rd_data),
      .strm_rd_err_i      (strm_rd_err),
      .strm_rd_pop_o      (strm_rd_pop),
      .strm_wr_ready_i    (strm_wr_ready),
      .strm_wr_reserve_o  (strm_wr_reserve),
      .strm_wr_push_o     (strm_wr_push),
      .strm_wr_data_o     (strm_wr_data),
      .strm_drained_i     (strm_drained),
      .strm_wr_err_i      (strm_wr_err),
      .strm_flush_o       (strm_flush),
      .stream_clk_en_o    (fpss_stream_clk_en),
      .perf_fpu_busy_o    (perf_fpu_busy),
      .perf_stream_stall_o(perf_stream_stall),
      .trace_fp_issue_o   (trace_fp_issue_o),
      .trace_fp_wb_o      (trace_fp_wb_o)
  );

  // -------------------------------------------------------------------------------------
  // TCDM data port: core LSU and FP LSU.
  // -------------------------------------------------------------------------------------
  // LR/SC reservations are held per hart index inside the cluster; the core knows only its
  // mhartid, which is offset by the hart-ID base strap.
  always_comb begin : proc_core_dreq_hart
    core_dreq_hart      = core_dreq;
    core_dreq_hart.hart = HartIdxBits;
  end

  nj_core_complex_dport_mux u_dport_mux (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .core_req_valid_i(core_dreq_valid),
      .core_req_i      (core_dreq_hart),
      .core_gnt_o      (core_dgnt),
      .core_rsp_o      (core_drsp),
      .fp_req_valid_i  (fp_dreq_valid),
      .fp_req_i        (fp_dreq),
      .fp_gnt_o        (fp_dgnt),
      .fp_rsp_o        (fp_drsp),
      .port_req_valid_o(tcdm_req_valid_o[0]),
      .port_req_o      (tcdm_req_o[0]),
      .port_gnt_i      (tcdm_gnt_i[0]),
      .port_rsp_i      (tcdm_rsp_i[0]),
      .sel_o           (dport_sel)
  );

  // -------------------------------------------------------------------------------------
  // Stream configuration demux and stream units. The core completes accesses to a stream
  // index at or beyond NumStreams itself; such a request is accepted here without effect.
  // -------------------------------------------------------------------------------------
  always_comb begin : proc_scfg_demux
    scfg_ready = 1'b1;
    scfg_rsp = '0;
    for (int unsigned s = 0; s < S; s++) begin
      strm_scfg_valid[s] = scfg_valid && (32'(scfg_req.stream) == s);
      if (32'(scfg_req.stream) == s) begin
        scfg_ready = strm_scfg_ready[s];
      end
      scfg_rsp.valid = scfg_rsp.valid || strm_scfg_rsp[s].valid;
      scfg_rsp.rdata = scfg_rsp.rdata | (strm_scfg_rsp[s].valid ? strm_scfg_rsp[s].rdata : '0);
    end
  end

  for (genvar s = 0; s < S; s++) begin : gen_stream
    nj_stream #(
        .Cfg(Cfg)
    ) u_stream (
        .clk_i           (clk_stream),
        .rst_ni          (rst_ni),
        .hart_idx_i      (HartIdxBits),
        .scfg_valid_i    (strm_scfg_valid[s]),
        .scfg_req_i      (scfg_req),
        .scfg_ready_o    (strm_scfg_ready[s]),
        .scfg_rsp_o      (strm_scfg_rsp[s]),
        .tcdm_req_valid_o(strm_req_valid[s]),
        .tcdm_req_o      (strm_req[s]),
        .tcdm_gnt_i      (strm_gnt[s]),
        .tcdm_rsp_i      (strm_rsp[s]),
        .lend_req_valid_o(strm_lend_req_valid[s]),
        .lend_req_o      (strm_lend_req[s]),
        .lend_gnt_i      (strm_lend_gnt[(s+1)%S]),
        .lend_rsp_i      (strm_lend_rsp[(s+1)%S]),
        .lend_ok_i       (strm_lend_ok[(s+1)%S]),
        .port_busy_o     (strm_port_busy[s]),
        .rd_valid_o      (strm_rd_valid[s]),
        .rd_data_o       (strm_rd_data[s]),
        .rd_err_o        (strm_rd_err[s]),
        .rd_pop_i        (strm_rd_pop[s]),
        .wr_ready_o      (strm_wr_ready[s]),
        .wr_reserve_i    (strm_wr_reserve[s]),
        .wr_push_i       (strm_wr_push[s]),
        .wr_data_i       (strm_wr_data[s]),
        .flush_i         (strm_flush),
        .drained_o       (strm_drained[s]),
        .active_o        (strm_active[s]),
        .wr_err_o        (strm_wr_err[s])
    );
  end

  // Stream port s carries unit s and the index fetches of unit (s - 1) mod S, whose partner
  // it is (stream chapter). strm_lend_*[s] are the lend side of port s's mux.
  if (S > 1) begin : gen_stream_ports
    for (genvar s = 0; s < S; s++) begin : gen_port
      nj_stream_port_mux u_port_mux (
          .clk_i           (clk_stream),
          .rst_ni          (rst_ni),
          .own_req_valid_i (strm_req_valid[s]),
          .own_req_i       (strm_req[s]),
          .own_gnt_o       (strm_gnt[s]),
          .own_rsp_o       (strm_rsp[s]),
          .own_port_busy_i (strm_port_busy[s]),
          .lend_req_valid_i(strm_lend_req_valid[(s+S-1)%S]),
          .lend_req_i      (strm_lend_req[(s+S-1)%S]),
          .lend_gnt_o      (strm_lend_gnt[s]),
          .lend_rsp_o      (strm_lend_rsp[s]),
          .lend_ok_o       (strm_lend_ok[s]),
          .port_req_valid_o(tcdm_req_valid_o[1+s]),
          .port_req_o      (tcdm_req_o[1+s]),
          .port_gnt_i      (tcdm_gnt_i[1+s]),
          .port_rsp_i      (tcdm_rsp_i[1+s])
      );
    end
  end else begin : gen_stream_port
    // One unit: its partner would be itself; index fetches use its own port.
    assign tcdm_req_valid_o[1] = strm_req_valid[0];
    assign tcdm_req_o[1] = strm_req[0];
    assign strm_gnt[0] = tcdm_gnt_i[1];
    assign strm_rsp[0] = tcdm_rsp_i[1];
    assign strm_lend_gnt[0] = 1'b0;
    assign strm_lend_rsp[0] = '0;
    assign strm_lend_ok[0] = 1'b0;
  end

  // -------------------------------------------------------------------------------------
  // Performance events, hart status and mie.MTIE (registered).
  // -------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_status_regs
    if (!rst_ni) begin
      perf_q <= '0;
      status_q <= '0;
      mtie_q <= 1'b0;
    end else begin
      perf_q.cycle_active <= core_clk_en;
      perf_q.cycle_gated <= !core_clk_en;
      perf_q.instr_retired <= core_perf.instr_retired && core_clk_en;
      perf_q.offload_stall <= core_perf.offload_stall && core_clk_en;
      perf_q.fpu_busy <= perf_fpu_busy;
      perf_q.stream_stall <= perf_stream_stall;
      perf_q.bank_conflict <= |(tcdm_req_valid_o & ~tcdm_gnt_i);
      perf_q.l0_miss <= l0_miss;
      status_q.parked <= core_status.parked;
      status_q.sleeping <= core_status.sleeping;
      status_q.fp_busy <= !fpss_idle;
      mtie_q <= irq_enable[IrqMti];
    end
  end

  // Core events the core complex forms itself, and the mux select (observed by checkers).
  assign unused_core_bits = {core_perf.cycle_active, core_perf.cycle_gated, core_perf.fpu_busy,
                             core_perf.stream_stall, core_perf.bank_conflict,
                             core_perf.l0_miss, core_status.fp_busy, dport_sel};

  assign perf_o = perf_q;
  assign dbg_rsp_o = core_dbg_rsp;
  assign hart_status_o = status_q;
  assign mtie_o = mtie_q;

endmodule
