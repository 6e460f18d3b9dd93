// nj_ctrl: the cluster control block.
//
// The PeakRDL-generated register block nj_ctrl_regs (map in nj_ctrl_regs.rdl) behind a
// round-robin arbiter fed by the host's AXI4 port and one peripheral port per hart, plus the
// hand-written state a register block cannot hold: wake and EOC (nj_ctrl_wake), the barrier
// (nj_ctrl_barrier), the timer interrupts and the least mtimecmp of the harts with mie.MTIE
// set (nj_ctrl_timer; mtime comes from the power controller), the live performance counters
// (nj_ctrl_perf), the per-hart register arrays sized by Cfg.NumHarts (nj_ctrl_hart_regs) and
// the TCDM ECC log and scrubber counters (nj_ctrl_ecc). Every output is a register.
// Latency and handshakes: see nj_ctrl_axi_port, nj_ctrl_hart_port and the registers chapter
// of the documentation (a hart's register write answers 3 cycles after its handshake, a read
// 4 cycles; a barrier read waits for the release without blocking other ports).
module nj_ctrl #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain
) (
    input logic clk_i,
    input logic rst_ni,

    // Host AXI4 subordinate port (control window) from the interconnect
    input  nj_pkg::nj_axi_req_t axi_req_i,
    output nj_pkg::nj_axi_rsp_t axi_rsp_o,

    // Per-hart peripheral ports
    input  logic                  [Cfg.NumHarts-1:0] periph_req_valid_i,
    input  nj_pkg::nj_mem32_req_t [Cfg.NumHarts-1:0] periph_req_i,
    output logic                  [Cfg.NumHarts-1:0] periph_req_ready_o,
    output nj_pkg::nj_mem32_rsp_t [Cfg.NumHarts-1:0] periph_rsp_o,

    // Per-hart control and status
    output nj_pkg::nj_hart_ctrl_t   [Cfg.NumHarts-1:0] hart_ctrl_o,
    input  nj_pkg::nj_hart_status_t [Cfg.NumHarts-1:0] hart_status_i,
    input  nj_pkg::nj_perf_event_t  [Cfg.NumHarts-1:0] perf_i,
    input  logic                    [Cfg.NumHarts-1:0] mtie_i,  // mie.MTIE (a register)

    // Straps, interrupt sources (already synchronized), mtime and cluster events
    input logic [31:0]               hart_id_base_i,
    input logic [Cfg.NumHarts-1:0]   irq_ext_i,
    input logic [63:0]               mtime_i,
    input nj_ctrl_pkg::nj_ctrl_evt_t evt_i,

    // TCDM reliability: register values out, ECC events and state in
    output nj_pkg::nj_tcdm_cfg_t     tcdm_cfg_o,
    input  nj_pkg::nj_tcdm_ecc_evt_t tcdm_ecc_i,
    input  nj_pkg::nj_tcdm_status_t  tcdm_status_i,

    // Power controller and cores
    output logic [15:0] qch_timeout_o,        // QCH_TIMEOUT
    output logic [63:0] mtime_o,              // mtime, for the time CSRs
    output logic [63:0] mtimecmp_min_o,       // least MTIMECMP of the harts with MTIE set
    output logic        mtimecmp_settling_o,  // mtimecmp_min_o does not show a write or
                                              // a change of mtie_i yet

    // Host interrupts
    output logic irq_eoc_o,
    output logic irq_dma_o,
    output logic irq_err_o
);

  localparam int unsigned NumHarts = Cfg.NumHarts;
  localparam int unsigned MapHarts = nj_ctrl_pkg::MapHarts;
  localparam int unsigned NumReq = NumHarts + 1;  // harts, then the host
  localparam int unsigned HostReq = NumHarts;
  localparam nj_pkg::nj_tcdm_addr_t BankMask = nj_pkg::nj_tcdm_addr_t'(Cfg.TcdmBanks - 1);

  if (!nj_cfg_pkg::cfg_check(Cfg)) begin : gen_check_cfg
    $error("nj_ctrl: invalid configuration record");
  end
  if (NumHarts > MapHarts) begin : gen_check_harts
    $error("nj_ctrl: the register map has entries for at most 8 harts");
  end

  // Requesters and the register block interface
  logic                          [NumReq-1:0] req_valid;
  nj_ctrl_pkg::nj_ctrl_reg_req_t [NumReq-1:0] req;
  logic                          [NumReq-1:0] req_gnt;
  logic                          [NumReq-1:0] rsp_valid;
  nj_ctrl_pkg::nj_ctrl_reg_rsp_t              rsp;

  logic                                 cpuif_req;
  logic                                 cpuif_req_is_wr;
  logic [nj_ctrl_pkg::RegAddrWidth-1:0] cpuif_addr;
  logic [nj_ctrl_pkg::RegDataWidth-1:0] cpuif_wr_data;
  logic [nj_ctrl_pkg::RegDataWidth-1:0] cpuif_wr_biten;
  logic                                 cpuif_req_stall_wr;
  logic                                 cpuif_req_stall_rd;
  logic                                 cpuif_rd_ack;
  logic                                 cpuif_rd_err;
  logic [nj_ctrl_pkg::RegDataWidth-1:0] cpuif_rd_data;
  logic                                 cpuif_wr_ack;
  logic                                 cpuif_wr_err;

  nj_ctrl_regs_pkg::nj_ctrl_regs__in_t  hwif_in;
  nj_ctrl_regs_pkg::nj_ctrl_regs__out_t hwif_out;

  // Hand-written state
  logic [NumHarts-1:0] barrier_mask;
  logic [NumHarts-1:0] barrier_arrive;
  logic [NumHarts-1:0] barrier_arrived;
  logic [NumHarts-1:0] barrier_release;
  logic [31:0] barrier_count;
  logic [31:0] barrier_count_next;

  logic [NumHarts-1:0] wake_mask;
  logic [NumHarts-1:0] wake_clear_mask;
  logic [NumHarts-1:0] eoc_write;
  logic [NumHarts-1:0] run;
  logic [NumHarts-1:0] wake_irq;
  logic [NumHarts-1:0] done;
  logic [nj_ctrl_pkg::NumIrqs-1:0] irq_clear;
  logic [nj_ctrl_pkg::NumIrqs-1:0] irq_enable;
  logic [nj_ctrl_pkg::NumIrqs-1:0] irq_status;
  logic [nj_ctrl_pkg::NumIrqs-1:0] irq;

  logic [NumHarts-1:0][63:0] mtimecmp;
  logic mtimecmp_write;
  logic [NumHarts-1:0] msip;
  logic [63:0] mtime;
  logic [NumHarts-1:0] mtip;
  logic [NumHarts-1:0] meip;

  nj_ctrl_pkg::nj_ctrl_evt_t evt_q;
  nj_pkg::nj_hart_status_t [NumHarts-1:0] hart_status_q;
  logic [NumHarts-1:0] status_parked;
  logic [NumHarts-1:0] status_sleeping;
  logic [NumHarts-1:0] status_fp_busy;
  logic [NumHarts-1:0][nj_ctrl_pkg::NumCoreCounters-1:0][63:0] core_count;
  logic [nj_ctrl_pkg::NumClusterCounters-1:0][63:0] cluster_count;
  logic perf_snapshot;
  logic boot_init_done_q;

  logic [nj_pkg::TcdmEvtCountWidth-1:0] ecc_corr_evt;
  logic [nj_pkg::TcdmEvtCountWidth-1:0] ecc_uncorr_evt;
  logic ecc_err_evt;
  logic [31:0] ecc_corr_count;
  logic [31:0] ecc_uncorr_count;
  logic ecc_log_valid;
  logic ecc_log_multiple;
  logic ecc_log_overflow;
  nj_pkg::nj_tcdm_addr_t ecc_first_addr;
  logic [7:0] ecc_first_syndrome;
  nj_pkg::nj_tcdm_src_e ecc_first_src;
  nj_pkg::nj_tcdm_addr_t ecc_last_addr;
  logic [7:0] ecc_last_syndrome;
  nj_pkg::nj_tcdm_src_e ecc_last_src;
  logic [31:0] scrub_sweep_count;
  logic [31:0] scrub_repair_count;
  nj_pkg::nj_tcdm_status_t tcdm_status;

  // ---------------------------------------------------------------------------------------
  // Ports and arbitration
  // ---------------------------------------------------------------------------------------
  for (genvar h = 0; h < NumHarts; h++) begin : gen_hart_port
    nj_ctrl_hart_port u_hart_port (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .periph_req_valid_i   (periph_req_valid_i[h]),
        .periph_req_i         (periph_req_i[h]),
        .periph_req_ready_o   (periph_req_ready_o[h]),
        .periph_rsp_o         (periph_rsp_o[h]),
        .barrier_participant_i(barrier_mask[h]),
        .barrier_count_i      (barrier_count),
        .barrier_arrive_o     (barrier_arrive[h]),
        .barrier_release_i    (barrier_release[h]),
        .barrier_count_next_i (barrier_count_next),
        .reg_req_valid_o      (req_valid[h]),
        .reg_req_o            (req[h]),
        .reg_gnt_i            (req_gnt[h]),
        .reg_rsp_valid_i      (rsp_valid[h]),
        .reg_rsp_i            (rsp)
    );
  end

  nj_ctrl_axi_port u_axi_port (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .axi_req_i      (axi_req_i),
      .axi_rsp_o      (axi_rsp_o),
      .reg_req_valid_o(req_valid[HostReq]),
      .reg_req_o      (req[HostReq]),
      .reg_gnt_i      (req_gnt[HostReq]),
      .reg_rsp_valid_i(rsp_valid[HostReq]),
      .reg_rsp_i      (rsp)
  );

  nj_ctrl_reg_arb #(
      .NumReq  (NumReq),
      .NumHarts(NumHarts)
  ) u_reg_arb (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .req_valid_i         (req_valid),
      .req_i               (req),
      .gnt_o               (req_gnt),
      .rsp_valid_o         (rsp_valid),
      .rsp_o               (rsp),
      .cpuif_req_o         (cpuif_req),
      .cpuif_req_is_wr_o   (cpuif_req_is_wr),
      .cpuif_addr_o        (cpuif_addr),
      .cpuif_wr_data_o     (cpuif_wr_data),
      .cpuif_wr_biten_o    (cpuif_wr_biten),
      .cpuif_req_stall_wr_i(cpuif_req_stall_wr),
      .cpuif_req_stall_rd_i(cpuif_req_stall_rd),
      .cpuif_rd_ack_i      (cpuif_rd_ack),
      .cpuif_rd_err_i      (cpuif_rd_err),
      .cpuif_rd_data_i     (cpuif_rd_data),
      .cpuif_wr_ack_i      (cpuif_wr_ack),
      .cpuif_wr_err_i      (cpuif_wr_err)
  );

  nj_ctrl_regs u_regs (
      .clk                 (clk_i),
      .arst_n              (rst_ni),
      .s_cpuif_req         (cpuif_req),
      .s_cpuif_req_is_wr   (cpuif_req_is_wr),
      .s_cpuif_addr        (cpuif_addr),
      .s_cpuif_wr_data     (cpuif_wr_data),
      .s_cpuif_wr_biten    (cpuif_wr_biten),
      .s_cpuif_req_stall_wr(cpuif_req_stall_wr),
      .s_cpuif_req_stall_rd(cpuif_req_stall_rd),
      .s_cpuif_rd_ack      (cpuif_rd_ack),
      .s_cpuif_rd_err      (cpuif_rd_err),
      .s_cpuif_rd_data     (cpuif_rd_data),
      .s_cpuif_wr_ack      (cpuif_wr_ack),
      .s_cpuif_wr_err      (cpuif_wr_err),
      .hwif_in             (hwif_in),
      .hwif_out            (hwif_out)
  );

  // ---------------------------------------------------------------------------------------
  // Hand-written state
  // ---------------------------------------------------------------------------------------
  nj_ctrl_barrier #(
      .NumHarts(NumHarts)
  ) u_barrier (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .mask_i      (barrier_mask),
      .arrive_i    (barrier_arrive),
      .arrived_o   (barrier_arrived),
      .release_o   (barrier_release),
      .count_o     (barrier_count),
      .count_next_o(barrier_count_next)
  );

  nj_ctrl_wake #(
      .NumHarts(NumHarts)
  ) u_wake (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .wake_write_i      (hwif_out.WAKE.mask.swmod),
      .wake_mask_i       (wake_mask),
      .wake_clear_write_i(hwif_out.WAKE_IRQ_CLEAR.mask.swmod),
      .wake_clear_mask_i (wake_clear_mask),
      .eoc_write_i       (eoc_write),
      .irq_clear_i       (irq_clear),
      .irq_enable_i      (irq_enable),
      .dma_done_i        (evt_q.dma_done),
      .err_event_i       (evt_q.dma_err || ecc_err_evt),
      .run_o             (run),
      .wake_irq_o        (wake_irq),
      .done_o            (done),
      .irq_status_o      (irq_status),
      .irq_o             (irq)
  );

  // A MTIMECMP write of any hart (absent harts' entries change nothing; counting them only
  // lengthens the settling flag).
  always_comb begin : proc_mtimecmp_write
    mtimecmp_write = 1'b0;
    for (int unsigned h = 0; h < MapHarts; h++) begin
      mtimecmp_write |= hwif_out.MTIMECMP[h].req && hwif_out.MTIMECMP[h].req_is_wr;
    end
  end

  nj_ctrl_timer #(
      .NumHarts(NumHarts)
  ) u_timer (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .irq_ext_i          (irq_ext_i),
      .mtime_i            (mtime_i),
      .mtimecmp_i         (mtimecmp),
      .mtimecmp_write_i   (mtimecmp_write),
      .mtie_i             (mtie_i),
      .mtime_o            (mtime),
      .mtip_o             (mtip),
      .meip_o             (meip),
      .mtimecmp_min_o     (mtimecmp_min_o),
      .mtimecmp_settling_o(mtimecmp_settling_o)
  );

  nj_ctrl_perf #(
      .NumHarts(NumHarts)
  ) u_perf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (hwif_out.PERF_CTRL.enable.value),
      .clear_i        (hwif_out.PERF_CTRL.clear.value),
      .perf_i         (perf_i),
      .evt_i          (evt_q),
      .ecc_corr_i     (ecc_corr_evt),
      .ecc_uncorr_i   (ecc_uncorr_evt),
      .core_count_o   (core_count),
      .cluster_count_o(cluster_count)
  );

  nj_ctrl_hart_regs #(
      .NumHarts(NumHarts)
  ) u_hart_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .eoc_req_i      (hwif_out.EOC),
      .eoc_rsp_o      (hwif_in.EOC),
      .msip_req_i     (hwif_out.MSIP),
      .msip_rsp_o     (hwif_in.MSIP),
      .mtimecmp_req_i (hwif_out.MTIMECMP),
      .mtimecmp_rsp_o (hwif_in.MTIMECMP),
      .perf_req_i     (hwif_out.PERF_CORE),
      .perf_rsp_o     (hwif_in.PERF_CORE),
      .done_i         (done),
      .perf_snapshot_i(perf_snapshot),
      .core_count_i   (core_count),
      .eoc_write_o    (eoc_write),
      .msip_o         (msip),
      .mtimecmp_o     (mtimecmp)
  );

  nj_ctrl_ecc #(
      .NumBanks(Cfg.TcdmBanks)
  ) u_ecc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ecc_i           (tcdm_ecc_i),
      .status_i        (tcdm_status_i),
      .clear_counts_i  (hwif_out.ECC_CLEAR.counts.value),
      .clear_log_i     (hwif_out.ECC_CLEAR.log.value),
      .corr_count_o    (ecc_corr_count),
      .uncorr_count_o  (ecc_uncorr_count),
      .log_valid_o     (ecc_log_valid),
      .log_multiple_o  (ecc_log_multiple),
      .log_overflow_o  (ecc_log_overflow),
      .first_addr_o    (ecc_first_addr),
      .first_syndrome_o(ecc_first_syndrome),
      .first_src_o     (ecc_first_src),
      .last_addr_o     (ecc_last_addr),
      .last_syndrome_o (ecc_last_syndrome),
      .last_src_o      (ecc_last_src),
      .sweep_count_o   (scrub_sweep_count),
      .repair_count_o  (scrub_repair_count),
      .status_o        (tcdm_status),
      .corr_evt_o      (ecc_corr_evt),
      .uncorr_evt_o    (ecc_uncorr_evt),
      .err_evt_o       (ecc_err_evt)
  );

  // Inputs sampled once: cluster events, hart status.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
      hart_status_q <= '0;
    end else begin
      evt_q <= evt_i;
      hart_status_q <= hart_status_i;
    end
  end

  // BOOT_ADDR takes Cfg.BootAddrReset in the first cycle after reset; the register block's
  // own reset value is zero because its fields reset asynchronously to constants only.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_init_done_q <= 1'b0;
    end else begin
      boot_init_done_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Register block fields
  // ---------------------------------------------------------------------------------------
  always_comb begin
    barrier_mask = hwif_out.BARRIER_MASK.mask.value[NumHarts-1:0];
    wake_mask = hwif_out.WAKE.mask.value[NumHarts-1:0];
    wake_clear_mask = hwif_out.WAKE_IRQ_CLEAR.mask.value[NumHarts-1:0];
    irq_enable[nj_ctrl_pkg::IrqEoc] = hwif_out.IRQ_ENABLE.eoc.value;
    irq_enable[nj_ctrl_pkg::IrqDma] = hwif_out.IRQ_ENABLE.dma.value;
    irq_enable[nj_ctrl_pkg::IrqErr] = hwif_out.IRQ_ENABLE.err.value;
    irq_clear[nj_ctrl_pkg::IrqEoc] = hwif_out.IRQ_CLEAR.eoc.value;
    irq_clear[nj_ctrl_pkg::IrqDma] = hwif_out.IRQ_CLEAR.dma.value;
    irq_clear[nj_ctrl_pkg::IrqErr] = hwif_out.IRQ_CLEAR.err.value;
    perf_snapshot = hwif_out.PERF_CTRL.snapshot.value;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      status_parked[h] = hart_status_q[h].parked;
      status_sleeping[h] = hart_status_q[h].sleeping;
      status_fp_busy[h] = hart_status_q[h].fp_busy;
    end
  end

  // Identification and configuration
  assign hwif_in.NUM_HARTS.value.next = Cfg.NumHarts;
  assign hwif_in.FLEN.value.next = Cfg.Flen;
  assign hwif_in.NUM_STREAMS.value.next = Cfg.NumStreams;
  assign hwif_in.TCDM_BYTES.value.next = Cfg.TcdmBytes;
  assign hwif_in.TCDM_BANKS.value.next = Cfg.TcdmBanks;
  assign hwif_in.L1_BYTES.value.next = Cfg.L1Bytes;
  assign hwif_in.HART_ID_BASE.value.next = hart_id_base_i;
  assign hwif_in.CLUSTER_BASE.value.next = Cfg.ClusterBase;
  assign hwif_in.BOOT_ADDR.addr.next = Cfg.BootAddrReset[31:2];
  assign hwif_in.BOOT_ADDR.addr.we = !boot_init_done_q;

  // Hart state, padded to the map's eight harts
  assign hwif_in.WAKE_IRQ_STATUS.pending.next = MapHarts'(wake_irq);
  assign hwif_in.RUN.run.next = MapHarts'(run);
  assign hwif_in.HART_STATUS.done.next = MapHarts'(done);
  assign hwif_in.HART_STATUS.parked.next = MapHarts'(status_parked);
  assign hwif_in.HART_STATUS.sleeping.next = MapHarts'(status_sleeping);
  assign hwif_in.HART_STATUS.fp_busy.next = MapHarts'(status_fp_busy);

  // Interrupts, timer and barrier
  assign hwif_in.IRQ_STATUS.eoc.next = irq_status[nj_ctrl_pkg::IrqEoc];
  assign hwif_in.IRQ_STATUS.dma.next = irq_status[nj_ctrl_pkg::IrqDma];
  assign hwif_in.IRQ_STATUS.err.next = irq_status[nj_ctrl_pkg::IrqErr];
  assign hwif_in.MTIME_LO.value.next = mtime[31:0];
  assign hwif_in.MTIME_HI.value.next = mtime[63:32];
  assign hwif_in.BARRIER_STATUS.arrived.next = MapHarts'(barrier_arrived);
  assign hwif_in.BARRIER.count.next = barrier_count;

  // Cluster counters, in the order of nj_ctrl_perf
  assign hwif_in.PERF_CLUSTER.DMA_RD_BEATS.LO.value.next = cluster_count[0][31:0];
  assign hwif_in.PERF_CLUSTER.DMA_RD_BEATS.HI.value.next = cluster_count[0][63:32];
  assign hwif_in.PERF_CLUSTER.DMA_WR_BEATS.LO.value.next = cluster_count[1][31:0];
  assign hwif_in.PERF_CLUSTER.DMA_WR_BEATS.HI.value.next = cluster_count[1][63:32];
  assign hwif_in.PERF_CLUSTER.DMA_BUSY.LO.value.next = cluster_count[2][31:0];
  assign hwif_in.PERF_CLUSTER.DMA_BUSY.HI.value.next = cluster_count[2][63:32];
  assign hwif_in.PERF_CLUSTER.ECC_CORR.LO.value.next = cluster_count[3][31:0];
  assign hwif_in.PERF_CLUSTER.ECC_CORR.HI.value.next = cluster_count[3][63:32];
  assign hwif_in.PERF_CLUSTER.ECC_UNCORR.LO.value.next = cluster_count[4][31:0];
  assign hwif_in.PERF_CLUSTER.ECC_UNCORR.HI.value.next = cluster_count[4][63:32];
  assign hwif_in.PERF_CLUSTER.QCH_DENY.LO.value.next = cluster_count[5][31:0];
  assign hwif_in.PERF_CLUSTER.QCH_DENY.HI.value.next = cluster_count[5][63:32];
  assign hwif_in.PERF_CLUSTER.L1_MISS.LO.value.next = cluster_count[6][31:0];
  assign hwif_in.PERF_CLUSTER.L1_MISS.HI.value.next = cluster_count[6][63:32];
  assign hwif_in.PERF_CLUSTER.DMA_RD_BEATS.LO.value.we = perf_snapshot;
  assign hwif_in.PERF_CLUSTER.DMA_RD_BEATS.HI.value.we = perf_snapshot;
  assign hwif_in.PERF_CLUSTER.DMA_WR_BEATS.LO.value.we = perf_snapshot;
  assign hwif_in.PERF_CLUSTER.DMA_WR_BEATS.HI.value.we = perf_snapshot;
  assign hwif_in.PERF_CLUSTER.DMA_BUSY.LO.value.we = perf_snapshot;
  assign hwif_in.PERF_CLUSTER.DMA_BUSY.HI.value.we = perf_snapshot;
  assign hwif_in.PERF_CLUSTER.ECC_CORR.LO.value.we = perf_snapshot;
  assign hwif_in.PERF_CLUSTER.ECC_CORR.HI.value.we = perf_snapshot;
  assign hwif_in.PERF_CLUSTER.ECC_UNCORR.LO.value.we = perf_snapshot;
  assign hwif_in.PERF_CLUSTER.ECC_UNCORR.HI.value.we = perf_snapshot;
  assign hwif_in.PERF_CLUSTER.QCH_DENY.LO.value.we = perf_snapshot;
  assign hwif_in.PERF_CLUSTER.QCH_DENY.HI.value.we = perf_snapshot;
  assign hwif_in.PERF_CLUSTER.L1_MISS.LO.value.we = perf_snapshot;
  assign hwif_in.PERF_CLUSTER.L1_MISS.HI.value.we = perf_snapshot;

  // TCDM status, ECC log and scrubber counters
  assign hwif_in.TCDM_STATUS.init_done.next = tcdm_status.init_done;
  assign hwif_in.TCDM_STATUS.mbist_active.next = tcdm_status.mbist_active;
  assign hwif_in.INJ_STATUS.armed.next = tcdm_status.inj_armed;
  assign hwif_in.ECC_CORR_COUNT.count.next = ecc_corr_count;
  assign hwif_in.ECC_UNCORR_COUNT.count.next = ecc_uncorr_count;
  assign hwif_in.ECC_STATUS.valid.next = ecc_log_valid;
  assign hwif_in.ECC_STATUS.multiple.next = ecc_log_multiple;
  assign hwif_in.ECC_STATUS.overflow.next = ecc_log_overflow;
  assign hwif_in.ECC_FIRST_ADDR.offset.next = ecc_first_addr;
  assign hwif_in.ECC_FIRST_INFO.syndrome.next = ecc_first_syndrome;
  assign hwif_in.ECC_FIRST_INFO.source.next = ecc_first_src;
  assign hwif_in.ECC_FIRST_INFO.bank.next = 5'(ecc_first_addr & BankMask);
  assign hwif_in.ECC_LAST_ADDR.offset.next = ecc_last_addr;
  assign hwif_in.ECC_LAST_INFO.syndrome.next = ecc_last_syndrome;
  assign hwif_in.ECC_LAST_INFO.source.next = ecc_last_src;
  assign hwif_in.ECC_LAST_INFO.bank.next = 5'(ecc_last_addr & BankMask);
  assign hwif_in.SCRUB_SWEEPS.count.next = scrub_sweep_count;
  assign hwif_in.SCRUB_REPAIRS.count.next = scrub_repair_count;

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      hart_ctrl_o[h].run = run[h];
      hart_ctrl_o[h].boot_addr = {hwif_out.BOOT_ADDR.addr.value, 2'b00};
      hart_ctrl_o[h].msip = msip[h];
      hart_ctrl_o[h].mtip = mtip[h];
      hart_ctrl_o[h].meip = meip[h];
      hart_ctrl_o[h].wake_irq = wake_irq[h];
      hart_ctrl_o[h].dma_irq = 1'b0;
    end
    irq_eoc_o = irq[nj_ctrl_pkg::IrqEoc];
    irq_dma_o = irq[nj_ctrl_pkg::IrqDma];
    irq_err_o = irq[nj_ctrl_pkg::IrqErr];
  end

  // TCDM control: register-block fields, which are registers.
  always_comb begin
    tcdm_cfg_o = '0;
    tcdm_cfg_o.scrub_enable = hwif_out.SCRUB_CTRL.enable.value;
    tcdm_cfg_o.scrub_interval = hwif_out.SCRUB_INTERVAL.cycles.value;
    tcdm_cfg_o.scrub_wait = hwif_out.SCRUB_WAIT.cycles.value;
    tcdm_cfg_o.inj_arm = hwif_out.INJ_CTRL.arm.value;
    tcdm_cfg_o.inj_disarm = hwif_out.INJ_CTRL.disarm.value;
    tcdm_cfg_o.inj_bank = hwif_out.INJ_BANK.bank.value;
    tcdm_cfg_o.inj_mask = {hwif_out.INJ_CHECK.mask.value, hwif_out.INJ_DATA_HI.mask.value,
                           hwif_out.INJ_DATA_LO.mask.value};
  end

  assign qch_timeout_o = hwif_out.QCH_TIMEOUT.cycles.value;
  assign mtime_o = mtime;

  // The scrubber's events are counted in nj_ctrl_ecc.
  logic unused_status;
  assign unused_status = ^{tcdm_status.sweep_done, tcdm_status.repairs};

  // The stored masks' bits above NumHarts have no effect.
  logic unused_hwif_out;
  assign unused_hwif_out = ^{hwif_out.BARRIER_MASK.mask.value,
                             hwif_out.WAKE.mask.value,
                             hwif_out.WAKE_IRQ_CLEAR.mask.value};

endmodule
