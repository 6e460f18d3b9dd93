// nj_dma_front: the DMA engine's front end.
//
// The host's AXI4 port (nj_ctrl_axi_port: 32-bit register accesses) and one nj_dma_hart_port
// per hart produce register accesses. Each is routed by offset: a read of a set's LAUNCH
// register goes to the launch unit (nj_dma_launch), everything else to a round-robin
// register arbiter (nj_ctrl_reg_arb) in front of the PeakRDL register block nj_dma_regs.
// The staging sets are the block's external STAGE region, held by nj_dma_stage for the
// configuration's harts and the host only (the sets of absent harts read 0). The wrapper
// holds what the block cannot: completion state (DONE_ID, XFER_STATUS writes at launch and
// completion) and, in nj_dma_stage, the per-set interrupt events and hart interrupt levels.
// Latency and handshakes: see the ports; a hart's register read answers 4 cycles after its
// handshake, a launch about 14 cycles. Every output is a register with no load inside the
// unit but the port (desc_valid_o and alloc_o share the launch unit's push register; the
// completion bookkeeping takes its own copy of the allocation).
module nj_dma_front #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    localparam int unsigned NumHarts = Cfg.NumHarts
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // host AXI4 subordinate port (DMA window)
    input  nj_pkg::nj_axi_req_t                      axi_req_i,
    output nj_pkg::nj_axi_rsp_t                      axi_rsp_o,
    // per-hart peripheral ports
    input  logic                  [NumHarts-1:0]     periph_req_valid_i,
    input  nj_pkg::nj_mem32_req_t [NumHarts-1:0]     periph_req_i,
    output logic                  [NumHarts-1:0]     periph_req_ready_o,
    output nj_pkg::nj_mem32_rsp_t [NumHarts-1:0]     periph_rsp_o,
    // power controller hold
    input  logic                                     launch_stop_i,
    // descriptor queue
    output logic                                     desc_valid_o,
    input  logic                                     desc_ready_i,
    output nj_dma_pkg::nj_dma_desc_t                 desc_o,
    // tag allocation and abort towards the completion unit
    output logic                                     alloc_o,
    output nj_dma_pkg::nj_dma_seq_t                  alloc_seq_o,
    output logic                                     abort_o,
    output nj_dma_pkg::nj_dma_seq_t                  abort_seq_o,
    // completion
    input  logic                                     done_valid_i,
    input  nj_dma_pkg::nj_dma_seq_t                  done_seq_i,
    input  nj_dma_pkg::nj_dma_set_t                  done_set_i,
    input  logic                                     done_failed_i,
    input  nj_dma_pkg::nj_dma_cause_e                done_cause_i,
    // status and interrupts
    output logic                                     busy_o,
    output logic                                     idle_o,
    output logic                  [NumHarts-1:0]     hart_irq_o
);

  import nj_dma_pkg::*;

  localparam int unsigned NumReq = NumHarts + 1;
  localparam int unsigned HostReq = NumHarts;

  if (NumHarts > 8) begin : gen_harts_check
    $error("nj_dma_front: the register map has staging sets for at most 8 harts");
  end

  // ---------------------------------------------------------------------------------------
  // Ports and routing
  // ---------------------------------------------------------------------------------------
  logic                          [NumReq-1:0] port_valid;
  nj_ctrl_pkg::nj_ctrl_reg_req_t [NumReq-1:0] port_req;
  logic                          [NumReq-1:0] port_gnt;
  logic                          [NumReq-1:0] port_rsp_valid;
  nj_ctrl_pkg::nj_ctrl_reg_rsp_t [NumReq-1:0] port_rsp;
  logic                          [NumReq-1:0] is_launch;
  nj_dma_set_t                   [NumReq-1:0] launch_set;
  logic                          [NumReq-1:0] reg_valid;
  logic                          [NumReq-1:0] reg_gnt;
  logic                          [NumReq-1:0] reg_rsp_valid;
  nj_ctrl_pkg::nj_ctrl_reg_rsp_t              reg_rsp;
  logic                          [NumReq-1:0] launch_valid;
  logic                          [NumReq-1:0] launch_gnt;
  logic                          [NumReq-1:0] launch_rsp_valid;
  logic                          [      31:0] launch_rsp_data;

  for (genvar h = 0; h < NumHarts; h++) begin : gen_hart_port
    nj_dma_hart_port u_hart_port (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .periph_req_valid_i(periph_req_valid_i[h]),
        .periph_req_i      (periph_req_i[h]),
        .periph_req_ready_o(periph_req_ready_o[h]),
        .periph_rsp_o      (periph_rsp_o[h]),
        .reg_req_valid_o   (port_valid[h]),
        .reg_req_o         (port_req[h]),
        .reg_gnt_i         (port_gnt[h]),
        .reg_rsp_valid_i   (port_rsp_valid[h]),
        .reg_rsp_i         (port_rsp[h])
    );
  end

  nj_ctrl_axi_port u_axi_port (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .axi_req_i      (axi_req_i),
      .axi_rsp_o      (axi_rsp_o),
      .reg_req_valid_o(port_valid[HostReq]),
      .reg_req_o      (port_req[HostReq]),
      .reg_gnt_i      (port_gnt[HostReq]),
      .reg_rsp_valid_i(port_rsp_valid[HostReq]),
      .reg_rsp_i      (port_rsp[HostReq])
  );

  // A read of offset SetStride*s + LaunchOffset (s < MaxSets) is a launch of set s.
  always_comb begin : proc_route
    for (int unsigned r = 0; r < NumReq; r++) begin
      is_launch[r] = !port_req[r].we && (port_req[r].addr < SetsEnd) &&
                     (port_req[r].addr[5:0] == LaunchOffset);
      launch_set[r] = port_req[r].addr[9:6];
      launch_valid[r] = port_valid[r] && is_launch[r];
      reg_valid[r] = port_valid[r] && !is_launch[r];
      port_gnt[r] = reg_gnt[r] || launch_gnt[r];
      port_rsp_valid[r] = reg_rsp_valid[r] || launch_rsp_valid[r];
      port_rsp[r].rdata = launch_rsp_valid[r] ? launch_rsp_data : reg_rsp.rdata;
      port_rsp[r].err = launch_rsp_valid[r] ? 1'b0 : reg_rsp.err;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Register block
  // ---------------------------------------------------------------------------------------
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

  nj_dma_regs_pkg::nj_dma_regs__in_t  hwif_in;
  nj_dma_regs_pkg::nj_dma_regs__out_t hwif_out;

  // NumHarts = MapHarts disables the arbiter's filter of absent-hart entries, which belongs
  // to the control block's map.
  nj_ctrl_reg_arb #(
      .NumReq  (NumReq),
      .NumHarts(nj_ctrl_pkg::MapHarts)
  ) u_reg_arb (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .req_valid_i         (reg_valid),
      .req_i               (port_req),
      .gnt_o               (reg_gnt),
      .rsp_valid_o         (reg_rsp_valid),
      .rsp_o               (reg_rsp),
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

  nj_dma_regs u_regs (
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
  // Staging sets (the register block's external STAGE region), sized by the configuration
  // ---------------------------------------------------------------------------------------
  nj_dma_stage_t [MaxSets-1:0] stage;
  nj_dma_regs_pkg::nj_dma_regs__STAGEx__in_t stage_rsp[MaxSets];
  logic launch_desc_valid;
  logic launch_alloc;
  logic last_id_we;
  nj_dma_set_t last_id_set;
  logic [31:0] last_id;
  logic [7:0] count;
  logic launch_active;
  nj_dma_seq_t next_seq;

  nj_dma_stage #(
      .Cfg(Cfg)
  ) u_stage (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ext_req_i    (hwif_out.STAGE),
      .ext_rsp_o    (stage_rsp),
      .stage_o      (stage),
      .last_id_we_i (last_id_we),
      .last_id_set_i(last_id_set),
      .last_id_i    (last_id),
      .done_valid_i (done_valid_i),
      .done_set_i   (done_set_i),
      .done_failed_i(done_failed_i),
      .hart_irq_o   (hart_irq_o)
  );

  // ---------------------------------------------------------------------------------------
  // Launch unit
  // ---------------------------------------------------------------------------------------

  nj_dma_launch #(
      .Cfg   (Cfg),
      .NumReq(NumReq)
  ) u_launch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (launch_valid),
      .req_set_i    (launch_set),
      .gnt_o        (launch_gnt),
      .rsp_valid_o  (launch_rsp_valid),
      .rsp_data_o   (launch_rsp_data),
      .stage_i      (stage),
      .launch_stop_i(launch_stop_i),
      .desc_valid_o (launch_desc_valid),
      .desc_ready_i (desc_ready_i),
      .desc_o       (desc_o),
      .alloc_o      (launch_alloc),
      .alloc_seq_o  (alloc_seq_o),
      .last_id_we_o (last_id_we),
      .last_id_set_o(last_id_set),
      .last_id_o    (last_id),
      .done_i       (done_valid_i),
      .count_o      (count),
      .active_o     (launch_active),
      .next_seq_o   (next_seq)
  );

  // ---------------------------------------------------------------------------------------
  // Completion state and status
  // ---------------------------------------------------------------------------------------
  nj_dma_seq_t done_id_q;
  logic busy_q;
  logic idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_cpl_state
    if (!rst_ni) begin
      done_id_q <= '1;
      busy_q    <= 1'b0;
      idle_q    <= 1'b1;
    end else begin
      if (done_valid_i) begin
        done_id_q <= done_seq_i;
      end
      busy_q <= (count != '0);
      idle_q <= (count == '0) && !launch_active;
    end
  end

  always_comb begin : proc_hwif_in
    hwif_in.INFO.lanes.next = 8'(Cfg.DmaLanes);
    hwif_in.INFO.queue_depth.next = 8'(Cfg.DmaQueueDepth);
    hwif_in.INFO.max_reads.next = 8'(Cfg.DmaMaxReads);
    hwif_in.INFO.max_writes.next = 8'(Cfg.DmaMaxWrites);
    hwif_in.DATA_WIDTH.bits.next = 16'(Cfg.DmaDataWidth);
    hwif_in.STATUS.count.next = count;
    hwif_in.STATUS.busy.next = (count != '0);
    hwif_in.STATUS.full.next = (count == 8'(Cfg.DmaQueueDepth));
    hwif_in.DONE_ID.id.next = done_id_q;
    hwif_in.NEXT_ID.id.next = next_seq;
    for (int unsigned s = 0; s < MaxSets; s++) begin
      hwif_in.STAGE[s] = stage_rsp[s];
    end
    // Entry t is written at the launch of its tag (pending) and at its completion; the two
    // never hit the same entry in one cycle (at most 8 transfers in flight, 16 entries).
    for (int unsigned t = 0; t < NumTags; t++) begin
      if (launch_alloc && (alloc_seq_o[TagWidth-1:0] == TagWidth'(t))) begin
        hwif_in.XFER_STATUS[t].seq.next = alloc_seq_o;
        hwif_in.XFER_STATUS[t].state.next = XferPending;
        hwif_in.XFER_STATUS[t].cause.next = CauseNone;
        hwif_in.XFER_STATUS[t].seq.we = 1'b1;
        hwif_in.XFER_STATUS[t].state.we = 1'b1;
        hwif_in.XFER_STATUS[t].cause.we = 1'b1;
      end else begin
        hwif_in.XFER_STATUS[t].seq.next = done_seq_i;
        hwif_in.XFER_STATUS[t].state.next = done_failed_i ? XferFailed : XferDone;
        hwif_in.XFER_STATUS[t].cause.next = done_failed_i ? done_cause_i : CauseNone;
        hwif_in.XFER_STATUS[t].seq.we = done_valid_i &&
                                        (done_seq_i[TagWidth-1:0] == TagWidth'(t));
        hwif_in.XFER_STATUS[t].state.we = hwif_in.XFER_STATUS[t].seq.we;
        hwif_in.XFER_STATUS[t].cause.we = hwif_in.XFER_STATUS[t].seq.we;
      end
    end
  end

  // The field's value holds the written ID from the cycle after its swmod pulse.
  logic abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_abort
    if (!rst_ni) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= hwif_out.ABORT.id.swmod;
    end
  end

  assign desc_valid_o = launch_desc_valid;
  assign alloc_o = launch_desc_valid;
  assign abort_o = abort_q;
  assign abort_seq_o = hwif_out.ABORT.id.value;
  assign busy_o = busy_q;
  assign idle_o = idle_q;

endmodule
