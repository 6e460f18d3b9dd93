// tb_top: top-level test bench of nj_cluster.
//
// Drives the 500 MHz cluster clock and the 400 MHz SoC clock (phase offset from the seed),
// both resets (falling at 1 ps, released in their own domain after 20 cycles; test mode
// low throughout), the straps and the idle
// values of the MBIST, external interrupt and RTC inputs, and connects the
// three AXI ports, the Q-channel (nj_qch_agent, which also stops and restarts the cluster
// clock as the SoC's clock controller), the DMI (nj_dmi_agent), the interrupt lines and each
// hart's commit trace
// (u_cluster.u_body.gen_hart[h].u_core_complex.trace_*) to the environment nj_tb_pkg::nj_env.
// The test-bench control interface lets the host program assert the cluster's resets in the
// middle of a run and drive the external interrupt lines; a shadow-memory checker is bound
// into every TCDM bank (nj_tcdm_bank_sb), and a probe keeps the host bridge's SoC face at each
// rise of drain mode (nj_tb_host_bridge_probe). An ndmreset of the debug module resets the model
// with the cluster's system reset; the SoC memory models are the SoC's (SoC reset only).
// The configuration comes from the macro NJ_CFG_SEL (0 edge_main, 1 sensor_node).
`ifndef NJ_CFG_SEL
`define NJ_CFG_SEL 0
`endif

module tb_top;
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned CfgSel = `NJ_CFG_SEL;
  localparam nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::cfg_select(CfgSel);
  localparam int unsigned NumHarts = Cfg.NumHarts;
  localparam int unsigned DmaDW = Cfg.DmaDataWidth;
  localparam int unsigned ClkHalfPs = 1000;  // 500 MHz
  localparam int unsigned SocClkHalfPs = 1250;  // 400 MHz
  localparam int unsigned RtcHalfPs = 500_000;  // 1 MHz real-time clock
  localparam int unsigned ResetCycles = 20;

  logic clk_free;
  logic clk_run_q;
  logic clk;
  logic soc_clk;
  logic rst_n;
  logic soc_rst_n;
  logic rtc;

  // ---------------------------------------------------------------------------------------
  // Clocks and resets
  // ---------------------------------------------------------------------------------------
  initial begin
    clk_free = 1'b0;
    forever #(ClkHalfPs) clk_free = ~clk_free;
  end

  // The SoC's clock gate of the cluster clock (enable from the Q-channel agent), glitch-free:
  // the enable changes only while the source clock is low.
  initial clk_run_q = 1'b1;
  always @(negedge clk_free) clk_run_q <= u_qch_if.clk_run;
  assign clk = clk_free & clk_run_q;

  initial begin
    int unsigned phase;
    soc_clk = 1'b0;
    phase = $urandom_range(2 * SocClkHalfPs - 1);
    #(phase);
    forever #(SocClkHalfPs) soc_clk = ~soc_clk;
  end

  // rtc_i: 1 MHz, or with +rtc_half_ps=<lo> each half period lo ps, and with
  // +rtc_half_ps_max=<hi> (hi > lo) each half period drawn from lo to hi ps. Its rising
  // edges are counted in u_ctl_if.rtc_edges (host mailbox NJ_HOST_RTC_EDGES).
  initial begin
    int unsigned half_lo;
    int unsigned half_hi;
    if (!$value$plusargs("rtc_half_ps=%d", half_lo)) half_lo = RtcHalfPs;
    if (!$value$plusargs("rtc_half_ps_max=%d", half_hi) || half_hi < half_lo) half_hi = half_lo;
    rtc = 1'b0;
    forever begin
      if (half_hi > half_lo) #($urandom_range(half_hi, half_lo));
      else #(half_lo);
      rtc = ~rtc;
    end
  end

  // Each reset starts high and falls at 1 ps, so that every asynchronously reset flop sees a
  // falling edge (its random initial state is cleared before the first clock edge). test_mode_i
  // stays low, as in an SoC: the cluster opens its clock gates while reset is asserted, so
  // flops behind a gate are reset at the clock edges of the reset period.
  logic test_mode;
  logic gate_src_irq;

  initial test_mode = 1'b0;
  // QREQn from time 0: high, or low with +qch_reset_stopped (a Q-channel controller that
  // resets into Q_STOPPED; nj_qch_agent).
  initial u_qch_if.qreqn = !$test$plusargs("qch_reset_stopped");
  // The DMI is idle until the environment's DMI agent drives it (after a +nj_mbist run too).
  initial begin
    u_dmi_if.req_valid = 1'b0;
    u_dmi_if.req_addr  = '0;
    u_dmi_if.req_op    = '0;
    u_dmi_if.req_data  = '0;
    u_dmi_if.rsp_ready = 1'b1;
  end
  assign u_qch_if.host_rsp_valid = u_s_axi_if.rvalid | u_s_axi_if.bvalid;
  assign u_qch_if.dmi_rsp_valid = u_dmi_if.rsp_valid;
  assign u_qch_if.drain_timeout = u_cluster.u_body.u_sys_ctrl.qch_timeout;

  initial begin
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
  end

  initial begin
    soc_rst_n = 1'b1;
    #1;
    soc_rst_n = 1'b0;
    repeat (ResetCycles) @(posedge soc_clk);
    soc_rst_n <= 1'b1;
  end

  // Reset under traffic: a request from the host program asserts both resets at once
  // (asynchronously) and each is released at an edge of its own clock.
  nj_tb_ctl_if u_ctl_if (.clk(clk_free));
  logic rst_hold;
  logic soc_rst_hold;
  logic dut_rst_n;
  logic dut_soc_rst_n;

  always @(posedge clk or posedge u_ctl_if.rst_req) begin
    if (u_ctl_if.rst_req) rst_hold <= 1'b1;
    else rst_hold <= 1'b0;
  end
  always @(posedge soc_clk or posedge u_ctl_if.rst_req) begin
    if (u_ctl_if.rst_req) soc_rst_hold <= 1'b1;
    else soc_rst_hold <= 1'b0;
  end
  initial begin
    rst_hold = 1'b0;
    soc_rst_hold = 1'b0;
  end
  assign dut_rst_n = rst_n && !rst_hold;
  assign dut_soc_rst_n = soc_rst_n && !soc_rst_hold;

  // The cluster's system resets (power-on reset or the debug module's ndmreset): the harts'
  // traces restart with them. The SoC memory models behind the narrow and DMA masters are
  // part of the SoC, which ndmreset does not reset: they take the SoC power-on reset and
  // answer every request they accepted before it.
  logic sys_rst_n;
  logic soc_sys_rst_n;
  logic hart_rst_n;
  assign sys_rst_n = u_cluster.u_body.sys_rst_n;
  assign soc_sys_rst_n = u_cluster.u_body.soc_sys_rst_n;
  assign hart_rst_n = dut_rst_n && (sys_rst_n !== 1'b0);
  assign u_ctl_if.sys_rst_n = sys_rst_n;
  assign u_ctl_if.soc_sys_rst_n = soc_sys_rst_n;
  // The reset sequence's drain mode (SoC domain, high from the start of an ndmreset's
  // sequence to its release): the host agent counts the sequences from its rise.
  assign u_ctl_if.soc_drain = u_cluster.u_body.soc_drain;
  assign u_ctl_if.rtc = rtc;

  // Shadow-memory checker in every TCDM bank: each read returns the last word written.
  bind nj_tcdm_bank nj_tcdm_bank_sb #(
      .Words(Words)
  ) u_bank_sb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .pipe_req_i(pipe_req),
      .pipe_we_i(pipe_we),
      .pipe_row_i(row_s1_q),
      .pipe_wdata_i(encode_data),
      .init_i(init_i),
      .init_row_i(init_row_i),
      .mbist_en_i(mbist_en_i),
      .read_s2_i(read_checked_s2),
      .row_s2_i(row_s2_q),
      .rdata_s2_i(rsp_o.rdata),
      .double_err_s2_i(dec_double_err)
  );

  // ---------------------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------------------
  nj_axi_if #(
      .DW(64),
      .IW(4)
  ) u_s_axi_if (
      .clk  (soc_clk),
      .rst_n(dut_soc_rst_n)
  );
  nj_axi_if #(
      .DW(64),
      .IW(8)
  ) u_m_axi_if (
      .clk  (soc_clk),
      .rst_n(dut_soc_rst_n)
  );
  nj_axi_if #(
      .DW(DmaDW),
      .IW(4)
  ) u_d_axi_if (
      .clk  (soc_clk),
      .rst_n(dut_soc_rst_n)
  );
  nj_irq_if u_irq_if (
      .clk  (clk),
      .rst_n(hart_rst_n)
  );
  // The Q-channel's reset is the cluster's: QACCEPTn and QDENY are low while it is asserted.
  nj_qch_if u_qch_if (
      .clk     (clk),
      .clk_free(clk_free),
      .soc_clk (soc_clk),
      .rst_n   (dut_rst_n)
  );
  nj_dmi_if u_dmi_if (
      .clk  (soc_clk),
      .rst_n(soc_rst_n)
  );

  // ---------------------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------------------
  logic [71:0] mbist_rdata;
  logic mbist_rvalid;
  logic mbist_en = 1'b0;
  logic mbist_req = 1'b0;
  logic mbist_we = 1'b0;
  logic [7:0] mbist_bank = '0;
  logic [8:0] mbist_row = '0;
  logic [71:0] mbist_wdata = '0;

  nj_cluster #(
      .CfgSel(`NJ_CFG_SEL)
  ) u_cluster (
      // clocks, resets, straps
      .clk_i(clk),
      .rst_ni(dut_rst_n),
      .soc_clk_i(soc_clk),
      .soc_rst_ni(dut_soc_rst_n),
      .test_mode_i(test_mode),
      .hart_id_base_i(32'h0),
      // host slave, SoC clock
      .s_axi_awid(u_s_axi_if.awid),
      .s_axi_awaddr(u_s_axi_if.awaddr),
      .s_axi_awlen(u_s_axi_if.awlen),
      .s_axi_awsize(u_s_axi_if.awsize),
      .s_axi_awburst(u_s_axi_if.awburst),
      .s_axi_awlock(u_s_axi_if.awlock),
      .s_axi_awcache(u_s_axi_if.awcache),
      .s_axi_awprot(u_s_axi_if.awprot),
      .s_axi_awqos(u_s_axi_if.awqos),
      .s_axi_awvalid(u_s_axi_if.awvalid),
      .s_axi_awready(u_s_axi_if.awready),
      .s_axi_wdata(u_s_axi_if.wdata),
      .s_axi_wstrb(u_s_axi_if.wstrb),
      .s_axi_wlast(u_s_axi_if.wlast),
      .s_axi_wvalid(u_s_axi_if.wvalid),
      .s_axi_wready(u_s_axi_if.wready),
      .s_axi_bid(u_s_axi_if.bid),
      .s_axi_bresp(u_s_axi_if.bresp),
      .s_axi_bvalid(u_s_axi_if.bvalid),
      .s_axi_bready(u_s_axi_if.bready),
      .s_axi_arid(u_s_axi_if.arid),
      .s_axi_araddr(u_s_axi_if.araddr),
      .s_axi_arlen(u_s_axi_if.arlen),
      .s_axi_arsize(u_s_axi_if.arsize),
      .s_axi_arburst(u_s_axi_if.arburst),
      .s_axi_arlock(u_s_axi_if.arlock),
      .s_axi_arcache(u_s_axi_if.arcache),
      .s_axi_arprot(u_s_axi_if.arprot),
      .s_axi_arqos(u_s_axi_if.arqos),
      .s_axi_arvalid(u_s_axi_if.arvalid),
      .s_axi_arready(u_s_axi_if.arready),
      .s_axi_rid(u_s_axi_if.rid),
      .s_axi_rdata(u_s_axi_if.rdata),
      .s_axi_rresp(u_s_axi_if.rresp),
      .s_axi_rlast(u_s_axi_if.rlast),
      .s_axi_rvalid(u_s_axi_if.rvalid),
      .s_axi_rready(u_s_axi_if.rready),
      // narrow master, SoC clock
      .m_axi_awid(u_m_axi_if.awid),
      .m_axi_awaddr(u_m_axi_if.awaddr),
      .m_axi_awlen(u_m_axi_if.awlen),
      .m_axi_awsize(u_m_axi_if.awsize),
      .m_axi_awburst(u_m_axi_if.awburst),
      .m_axi_awlock(u_m_axi_if.awlock),
      .m_axi_awcache(u_m_axi_if.awcache),
      .m_axi_awprot(u_m_axi_if.awprot),
      .m_axi_awqos(u_m_axi_if.awqos),
      .m_axi_awvalid(u_m_axi_if.awvalid),
      .m_axi_awready(u_m_axi_if.awready),
      .m_axi_wdata(u_m_axi_if.wdata),
      .m_axi_wstrb(u_m_axi_if.wstrb),
      .m_axi_wlast(u_m_axi_if.wlast),
      .m_axi_wvalid(u_m_axi_if.wvalid),
      .m_axi_wready(u_m_axi_if.wready),
      .m_axi_bid(u_m_axi_if.bid),
      .m_axi_bresp(u_m_axi_if.bresp),
      .m_axi_bvalid(u_m_axi_if.bvalid),
      .m_axi_bready(u_m_axi_if.bready),
      .m_axi_arid(u_m_axi_if.arid),
      .m_axi_araddr(u_m_axi_if.araddr),
      .m_axi_arlen(u_m_axi_if.arlen),
      .m_axi_arsize(u_m_axi_if.arsize),
      .m_axi_arburst(u_m_axi_if.arburst),
      .m_axi_arlock(u_m_axi_if.arlock),
      .m_axi_arcache(u_m_axi_if.arcache),
      .m_axi_arprot(u_m_axi_if.arprot),
      .m_axi_arqos(u_m_axi_if.arqos),
      .m_axi_arvalid(u_m_axi_if.arvalid),
      .m_axi_arready(u_m_axi_if.arready),
      .m_axi_rid(u_m_axi_if.rid),
      .m_axi_rdata(u_m_axi_if.rdata),
      .m_axi_rresp(u_m_axi_if.rresp),
      .m_axi_rlast(u_m_axi_if.rlast),
      .m_axi_rvalid(u_m_axi_if.rvalid),
      .m_axi_rready(u_m_axi_if.rready),
      // DMA master, SoC clock
      .d_axi_awid(u_d_axi_if.awid),
      .d_axi_awaddr(u_d_axi_if.awaddr),
      .d_axi_awlen(u_d_axi_if.awlen),
      .d_axi_awsize(u_d_axi_if.awsize),
      .d_axi_awburst(u_d_axi_if.awburst),
      .d_axi_awlock(u_d_axi_if.awlock),
      .d_axi_awcache(u_d_axi_if.awcache),
      .d_axi_awprot(u_d_axi_if.awprot),
      .d_axi_awqos(u_d_axi_if.awqos),
      .d_axi_awvalid(u_d_axi_if.awvalid),
      .d_axi_awready(u_d_axi_if.awready),
      .d_axi_wdata(u_d_axi_if.wdata),
      .d_axi_wstrb(u_d_axi_if.wstrb),
      .d_axi_wlast(u_d_axi_if.wlast),
      .d_axi_wvalid(u_d_axi_if.wvalid),
      .d_axi_wready(u_d_axi_if.wready),
      .d_axi_bid(u_d_axi_if.bid),
      .d_axi_bresp(u_d_axi_if.bresp),
      .d_axi_bvalid(u_d_axi_if.bvalid),
      .d_axi_bready(u_d_axi_if.bready),
      .d_axi_arid(u_d_axi_if.arid),
      .d_axi_araddr(u_d_axi_if.araddr),
      .d_axi_arlen(u_d_axi_if.arlen),
      .d_axi_arsize(u_d_axi_if.arsize),
      .d_axi_arburst(u_d_axi_if.arburst),
      .d_axi_arlock(u_d_axi_if.arlock),
      .d_axi_arcache(u_d_axi_if.arcache),
      .d_axi_arprot(u_d_axi_if.arprot),
      .d_axi_arqos(u_d_axi_if.arqos),
      .d_axi_arvalid(u_d_axi_if.arvalid),
      .d_axi_arready(u_d_axi_if.arready),
      .d_axi_rid(u_d_axi_if.rid),
      .d_axi_rdata(u_d_axi_if.rdata),
      .d_axi_rresp(u_d_axi_if.rresp),
      .d_axi_rlast(u_d_axi_if.rlast),
      .d_axi_rvalid(u_d_axi_if.rvalid),
      .d_axi_rready(u_d_axi_if.rready),
      // interrupts and time
      .irq_ext_i(u_ctl_if.irq_ext[NumHarts-1:0] | NumHarts'(gate_src_irq)),
      .rtc_i(rtc),
      .irq_eoc_o(u_irq_if.eoc),
      .irq_dma_o(u_irq_if.dma),
      .irq_err_o(u_irq_if.err),
      // Q-channel: driven by the host program's nj_quiesce/nj_unquiesce (nj_qch_agent)
      .qreqn_i(u_qch_if.qreqn),
      .qacceptn_o(u_qch_if.qacceptn),
      .qdeny_o(u_qch_if.qdeny),
      .qactive_o(u_qch_if.qactive),
      // debug module interface: driven by the host program's nj_tb_dmi_* calls (nj_dmi_agent)
      .dmi_req_valid_i(u_dmi_if.req_valid),
      .dmi_req_ready_o(u_dmi_if.req_ready),
      .dmi_req_addr_i(u_dmi_if.req_addr),
      .dmi_req_op_i(u_dmi_if.req_op),
      .dmi_req_data_i(u_dmi_if.req_data),
      .dmi_rsp_valid_o(u_dmi_if.rsp_valid),
      .dmi_rsp_ready_i(u_dmi_if.rsp_ready),
      .dmi_rsp_data_o(u_dmi_if.rsp_data),
      .dmi_rsp_resp_o(u_dmi_if.rsp_resp),
      // MBIST: driven by the MBIST driver below (+nj_mbist), idle otherwise
      .mbist_en_i(mbist_en),
      .mbist_req_i(mbist_req),
      .mbist_we_i(mbist_we),
      .mbist_bank_i(mbist_bank),
      .mbist_addr_i(mbist_row),
      .mbist_wdata_i(mbist_wdata),
      .mbist_rdata_o(mbist_rdata),
      .mbist_rvalid_o(mbist_rvalid)
  );

  // ---------------------------------------------------------------------------------------
  // Commit traces
  // ---------------------------------------------------------------------------------------
  virtual nj_trace_if trace_vifs[NumHarts];

  for (genvar h = 0; h < NumHarts; h++) begin : gen_trace
    nj_trace_if u_trace_if (
        .clk  (clk),
        .rst_n(hart_rst_n)
    );
    assign u_trace_if.int_rec = u_cluster.u_body.gen_hart[h].u_core_complex.trace_int_o;
    assign u_trace_if.int_wb_rec = u_cluster.u_body.gen_hart[h].u_core_complex.trace_int_wb_o;
    assign u_trace_if.fp_issue_rec = u_cluster.u_body.gen_hart[h].u_core_complex.trace_fp_issue_o;
    assign u_trace_if.fp_wb_rec = u_cluster.u_body.gen_hart[h].u_core_complex.trace_fp_wb_o;
    assign u_trace_if.mcause = u_cluster.u_body.gen_hart[h].u_core_complex.u_core.u_csr.mcause_q;
    initial trace_vifs[h] = u_trace_if;
  end

  // Wake latency of hart 0 after a clock-gated WFI (+wake_mon; idle otherwise).
  nj_tb_wake_mon #(
      .Hart(0)
  ) u_wake_mon (
      .clk_i(clk),
      .gate_en_i(u_cluster.u_body.gen_hart[0].u_core_complex.core_gate_en),
      .irq_pending_i(|(u_cluster.u_body.gen_hart[0].u_core_complex.irq &
                       u_cluster.u_body.gen_hart[0].u_core_complex.irq_enable)),
      .trace_valid_i(u_cluster.u_body.gen_hart[0].u_core_complex.trace_int_o.valid)
  );

  // Interrupt source timed to hart 0's clock gate (+irq_gate_src; idle otherwise): raises
  // hart 0's external interrupt line at a swept offset from the cycle the core's clock-gate
  // enable falls.
  nj_tb_irq_gate_src u_irq_gate_src (
      .clk_i        (clk),
      .gate_en_i    (u_cluster.u_body.gen_hart[0].u_core_complex.core_gate_en),
      .irq_cc_i     (u_cluster.u_body.hart_ctrl[0].meip),
      .trace_valid_i(u_cluster.u_body.gen_hart[0].u_core_complex.trace_int_o.valid),
      .trace_instr_i(u_cluster.u_body.gen_hart[0].u_core_complex.trace_int_o.instr),
      .trace_trap_i (u_cluster.u_body.gen_hart[0].u_core_complex.trace_int_o.trap),
      .mcause_i     (u_cluster.u_body.gen_hart[0].u_core_complex.u_core.u_csr.mcause_q),
      .irq_o        (gate_src_irq)
  );

  // The host bridge's SoC face when drain mode rises (the host agent reads it, u_ctl_if).
  nj_tb_host_bridge_probe u_host_bridge_probe (
      .clk_i        (soc_clk),
      .rst_ni       (soc_rst_n),
      .drain_i      (u_cluster.u_body.soc_drain),
      .bridge_req_i (u_cluster.u_body.u_soc_face.soc_host_req),
      .bridge_rsp_i (u_cluster.u_body.u_soc_face.soc_host_rsp),
      .waiting_o    (u_ctl_if.host_bridge_waiting),
      .drain_rises_o(u_ctl_if.drain_rises)
  );

  // Halt latency of every hart (debug request to halted; printed per halt).
  for (genvar h = 0; h < NumHarts; h++) begin : gen_dbg_mon
    nj_tb_dbg_mon #(
        .Hart(h)
    ) u_dbg_mon (
        .clk_i    (clk),
        .rst_ni   (hart_rst_n),
        .haltreq_i(u_cluster.u_body.gen_hart[h].u_core_complex.dbg_req_i.haltreq),
        .halted_i (u_cluster.u_body.gen_hart[h].u_core_complex.core_dbg_rsp.halted)
    );
  end

  // Figures of the memory initialization (TCDM chapter): cycles from the release of the
  // power-on reset to the first cycle with status_o.init_done high. tcdm_init_cycles counts
  // from the TCDM's init_rst_ni (cycle 0, the first cycle with it high), specified as 512 at
  // both configurations and checked; tcdm_init_cycles_from_pin counts from the cluster's
  // rst_ni pin, which adds the two-flop reset synchronizer (integration chapter): 514.
  // Cycle j is sampled at its falling edge (no race with the flops of the rising edge).
  task automatic count_init(input string name, input int unsigned spec, input bit from_pin);
    int unsigned n;
    // The synchronized reset starts from random state: wait for the pin's release first,
    // then for the synchronizer's output to follow (it rises at a clock edge).
    @(posedge rst_n);
    if (!from_pin) wait (u_cluster.u_body.rst_n === 1'b1);
    n = 0;
    @(negedge clk);
    while (!u_cluster.u_body.tcdm_status.init_done) begin
      @(negedge clk);
      n++;
    end
    $display("PERF %s = %0d cycles", name, n);
    if (n != spec) $error("%s %0d, specified %0d", name, n, spec);
  endtask

  initial count_init("tcdm_init_cycles", 512, 1'b0);
  initial count_init("tcdm_init_cycles_from_pin", 514, 1'b1);

  // ---------------------------------------------------------------------------------------
  // MBIST driver (+nj_mbist; TCDM chapter, MBIST port). After the memory initialization and
  // before the environment starts (no TCDM traffic): mbist_en_i without test mode must not
  // take the TCDM (mbist_active stays 0); then, in test mode, a March C- over every row of
  // every bank, one access per cycle, reads compared in order (3-cycle latency) with the
  // all-zero and all-one 72-bit patterns; finally two raw words written with inconsistent
  // check bits, at row MbistRow of banks 1 (data bit 3 flipped: single error) and 2 (data
  // bits 0 and 1: double error). The model is told of the double (nj_sb_tcdm_poison); the
  // host program reads both through the normal path.
  // ---------------------------------------------------------------------------------------
  import "DPI-C" function void nj_sb_tcdm_poison(input int addr);
  localparam int unsigned MbistRow = 300;
  localparam int unsigned MbistBanks = Cfg.TcdmBanks;
  localparam int unsigned MbistRows = Cfg.TcdmBytes / 8 / Cfg.TcdmBanks;
  logic mbist_done = 1'b0;
  int unsigned mbist_errors = 0;
  logic [71:0] mbist_exp_q[$];

  // Only after the reset: the port's output register holds random state before it.
  always @(posedge clk) begin : mbist_checker
    if (rst_n && (mbist_rvalid === 1'b1)) begin
      if (mbist_exp_q.size() == 0) begin
        $error("MBIST: unexpected read data");
        mbist_errors++;
      end else begin
        automatic logic [71:0] e = mbist_exp_q.pop_front();
        if (mbist_rdata !== e) begin
          if (mbist_errors < 10) $error("MBIST: read 0x%018x, expected 0x%018x", mbist_rdata, e);
          mbist_errors++;
        end
      end
    end
  end

  task automatic mbist_op(input bit we, input int unsigned bank, input int unsigned row,
                          input logic [71:0] d);
    mbist_req   <= 1'b1;
    mbist_we    <= we;
    mbist_bank  <= 8'(bank);
    mbist_row   <= 9'(row);
    mbist_wdata <= d;
    if (!we) mbist_exp_q.push_back(d);
    @(posedge clk);
  endtask

  // One March element over every (bank, row): up or down, read expecting r (if rd), then
  // write w (if wr).
  task automatic march(input bit up, input bit rd, input logic [71:0] r, input bit wr,
                       input logic [71:0] w);
    for (int unsigned k = 0; k < MbistBanks * MbistRows; k++) begin
      automatic int unsigned a = up ? k : MbistBanks * MbistRows - 1 - k;
      if (rd) mbist_op(1'b0, a % MbistBanks, a / MbistBanks, r);
      if (wr) mbist_op(1'b1, a % MbistBanks, a / MbistBanks, w);
    end
  endtask

  // With +nj_mbist the environment starts after the MBIST run: its AXI agents' handshake
  // outputs are held idle until then.
  initial begin : mbist_axi_idle
    if ($test$plusargs("nj_mbist")) begin
      u_s_axi_if.awvalid = 1'b0;
      u_s_axi_if.wvalid  = 1'b0;
      u_s_axi_if.arvalid = 1'b0;
      u_s_axi_if.bready  = 1'b0;
      u_s_axi_if.rready  = 1'b0;
      u_m_axi_if.awready = 1'b0;
      u_m_axi_if.wready  = 1'b0;
      u_m_axi_if.arready = 1'b0;
      u_m_axi_if.bvalid  = 1'b0;
      u_m_axi_if.rvalid  = 1'b0;
      u_d_axi_if.awready = 1'b0;
      u_d_axi_if.wready  = 1'b0;
      u_d_axi_if.arready = 1'b0;
      u_d_axi_if.bvalid  = 1'b0;
      u_d_axi_if.rvalid  = 1'b0;
    end
  end

  initial begin : mbist_driver
    int unsigned t0;
    logic [71:0] z = '0;
    logic [71:0] o = '1;
    if ($test$plusargs("nj_mbist")) begin
      @(posedge rst_n);
      while (!u_cluster.u_body.tcdm_status.init_done) @(posedge clk);
      repeat (4) @(posedge clk);
      // Functional mode: the enable is gated off.
      mbist_en <= 1'b1;
      repeat (6) @(posedge clk);
      if (u_cluster.u_body.tcdm_status.mbist_active !== 1'b0) begin
        $error("MBIST: mbist_en_i took effect without test mode");
        mbist_errors++;
      end
      mbist_en <= 1'b0;
      @(posedge clk);
      test_mode <= 1'b1;
      @(posedge clk);
      mbist_en <= 1'b1;
      @(posedge clk);
      t0 = $time / (2 * ClkHalfPs);
      march(1'b1, 1'b0, z, 1'b1, z);  // up (w0)
      march(1'b1, 1'b1, z, 1'b1, o);  // up (r0, w1)
      march(1'b1, 1'b1, o, 1'b1, z);  // up (r1, w0)
      march(1'b0, 1'b1, z, 1'b1, o);  // down (r0, w1)
      march(1'b0, 1'b1, o, 1'b1, z);  // down (r1, w0)
      march(1'b1, 1'b1, z, 1'b0, z);  // up (r0)
      mbist_op(1'b1, 1, MbistRow, 72'h8);  // single: data bit 3, check bits of zero
      mbist_op(1'b1, 2, MbistRow, 72'h3);  // double: data bits 0 and 1
      mbist_op(1'b0, 1, MbistRow, 72'h8);  // raw read back
      mbist_op(1'b0, 2, MbistRow, 72'h3);
      mbist_req <= 1'b0;
      repeat (6) @(posedge clk);
      if (u_cluster.u_body.tcdm_status.mbist_active !== 1'b1) begin
        $error("MBIST: mbist_active not set in test mode");
        mbist_errors++;
      end
      if (mbist_exp_q.size() != 0) begin
        $error("MBIST: %0d reads unanswered", mbist_exp_q.size());
        mbist_errors++;
      end
      $display("MBIST: March C- over %0d banks x %0d rows in %0d cycles, %0d errors", MbistBanks,
               MbistRows, $time / (2 * ClkHalfPs) - t0, mbist_errors);
      mbist_en <= 1'b0;
      @(posedge clk);
      test_mode <= 1'b0;
      repeat (4) @(posedge clk);
      if (mbist_errors != 0) $fatal(1, "MBIST: %0d errors", mbist_errors);
    end
    mbist_done = 1'b1;
    // The model exists once the environment has started (nj_sb_init, in zero time).
    #10;
    if ($test$plusargs("nj_mbist")) begin
      nj_sb_tcdm_poison(int'(Cfg.ClusterBase + (MbistRow * MbistBanks + 2) * 8));
    end
  end

  // ---------------------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------------------
  nj_tb_pkg::nj_env #(
      .DmaDW   (DmaDW),
      .NumHarts(NumHarts)
  ) env = null;
  int unsigned ndmresets = 0;

  // An ndmreset (system reset while the reset pins are released) resets the model's harts
  // and control block with the design's; the memory is kept, as in the design.
  always @(negedge sys_rst_n) begin
    if (env != null && rst_n && !u_ctl_if.rst_req && !rst_hold) begin
      $display("ENV: ndmreset: the model resets with the cluster");
      nj_tb_pkg::nj_sb_reset();
      ndmresets++;
    end
  end

  initial begin
    #2;
    wait (mbist_done);
    env = new(u_s_axi_if, u_m_axi_if, u_d_axi_if, u_irq_if, u_ctl_if, trace_vifs, CfgSel,
              Cfg.ClusterBase);
    env.host.qch = new(u_qch_if);
    env.host.dmi = new(u_dmi_if);
    env.run();
  end
endmodule
