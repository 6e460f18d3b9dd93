// nj_power_qactive: QACTIVE of the Q-channel, in the SoC clock domain.
//
// QACTIVE must follow host requests while the cluster clock is stopped, so it is formed on
// soc_clk_i: a host request presented at the SoC face of the host bridge (AW, W or AR
// valid) or accepted there and not yet answered (AW until B, AR until the last R, counted
// up to MaxTxn per direction); a DMI request pending at the debug module's SoC face and a
// pending timer interrupt (SoC-domain registers); the SoC faces draining after ndmreset
// (soc_face_hold_i, a register of the reset tree); any external interrupt line; and the
// cluster's busy state (a cluster-domain level, reset 0). Interrupt lines and the busy level
// cross through nj_cdc_sync. The counters take the SoC system reset (soc_sys_rst_ni): after
// ndmreset it releases only once every host transaction is answered, so they restart with
// nothing open; qactive_o and the synchronizers take the power-on reset. Latency: one SoC cycle
// from the host, DMI, timer and face terms, three from the synchronized levels. qactive_o is a
// register (reset 0).
module nj_power_qactive #(
    parameter  int unsigned NumIrqs  = 8,
    // Outstanding per direction at the SoC face of the host bridge: a request FIFO full of
    // AWs (ARs), the interconnect's host manager port full, and a B (R) FIFO full of
    // responses, each with at least its last beat.
    parameter  int unsigned MaxTxn   = nj_pkg::HostCdcDepth + nj_pkg::AxiIcMgrPortMaxTxn +
        ((nj_pkg::HostCdcRDepth > nj_pkg::HostCdcDepth) ? nj_pkg::HostCdcRDepth :
                                                          nj_pkg::HostCdcDepth),
    localparam int unsigned CntWidth = $clog2(MaxTxn + 1)
) (
    input  logic                soc_clk_i,
    input  logic                soc_rst_ni,
    input  logic                soc_sys_rst_ni,
    // SoC face of the host slave's bridge
    input  nj_pkg::nj_axi_req_t soc_host_req_i,
    input  nj_pkg::nj_axi_rsp_t soc_host_rsp_i,
    // asynchronous and cluster-domain levels
    input  logic [NumIrqs-1:0]  irq_ext_i,
    input  logic                soc_dmi_pending_i,
    input  logic                soc_timer_pending_i,
    input  logic                soc_face_hold_i,
    input  logic                cluster_busy_i,
    // Q-channel
    output logic                qactive_o
);

  localparam int unsigned NumLevels = NumIrqs + 1;

  logic [ NumLevels-1:0] level_sync;
  logic [  CntWidth-1:0] wr_cnt_q;
  logic [  CntWidth-1:0] rd_cnt_q;
  logic                  qactive_q;
  logic                  aw_fire;
  logic                  b_fire;
  logic                  ar_fire;
  logic                  rlast_fire;
  logic                  host_pending;

  nj_cdc_sync #(
      .Width(NumLevels)
  ) u_level_sync (
      .clk_i (soc_clk_i),
      .rst_ni(soc_rst_ni),
      .d_i   ({cluster_busy_i, irq_ext_i}),
      .q_o   (level_sync)
  );

  assign aw_fire = soc_host_req_i.aw_valid && soc_host_rsp_i.aw_ready;
  assign b_fire = soc_host_rsp_i.b_valid && soc_host_req_i.b_ready;
  assign ar_fire = soc_host_req_i.ar_valid && soc_host_rsp_i.ar_ready;
  assign rlast_fire = soc_host_rsp_i.r_valid && soc_host_req_i.r_ready && soc_host_rsp_i.r.last;

  assign host_pending = soc_host_req_i.aw_valid || soc_host_req_i.w_valid ||
      soc_host_req_i.ar_valid || (wr_cnt_q != '0) || (rd_cnt_q != '0);

  always_ff @(posedge soc_clk_i or negedge soc_sys_rst_ni) begin : proc_cnt_regs
    if (!soc_sys_rst_ni) begin
      wr_cnt_q <= '0;
      rd_cnt_q <= '0;
    end else begin
      wr_cnt_q <= wr_cnt_q + CntWidth'(aw_fire) - CntWidth'(b_fire);
      rd_cnt_q <= rd_cnt_q + CntWidth'(ar_fire) - CntWidth'(rlast_fire);
    end
  end

  always_ff @(posedge soc_clk_i or negedge soc_rst_ni) begin : proc_qactive_reg
    if (!soc_rst_ni) begin
      qactive_q <= 1'b0;
    end else begin
      qactive_q <= host_pending || soc_dmi_pending_i || soc_timer_pending_i ||
          soc_face_hold_i || (|level_sync);
    end
  end

  assign qactive_o = qactive_q;

endmodule
