// nj_power_formal: proof harness of the Q-channel of nj_power for SymbiYosys.
//
// Every quiesce condition (hart status, DMA idle, AXI traffic on the watched ports, host
// gate, DMI, timeout) is a free input. QREQn is sampled on clk_i: the device sees it only
// through its two-flop synchronizer, and a free input that may change at any edge covers
// every delay the crossing can add; it is free during reset (the device may be released in
// STOPPED or EXIT). Reset is asserted in the first cycle and may be asserted again at any
// time. The controller rules and the device properties are those of nj_power_formal_props
// (dv/assert/power), with QACCEPTn rising at most 4 cycles after QREQn (two synchronizer
// flops, the state register, the output register). soc_clk_i is tied to clk_i: the SoC
// domain only forms QACTIVE and counts mtime, which no property reads. The system resets are
// the power-on reset or a free request (ndmreset), and the timer's quiet term is free
// (mtimecmp_settling_i), rtc_i and mtimecmp_min_i constant. The reset tree's held level
// (sys_rst_held_i) is free.
module nj_power_formal #(
    parameter int unsigned CfgSel = nj_cfg_pkg::CfgSelEdgeMain,
    localparam nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::cfg_select(CfgSel),
    localparam int unsigned NumHarts = Cfg.NumHarts,
    localparam int unsigned NumAxiMon = 4
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   sys_rst_req_i,
    input logic                                   qreqn_i,
    input nj_pkg::nj_hart_status_t [NumHarts-1:0] hart_status_i,
    input logic                                   dma_idle_i,
    input logic                                   sys_rst_held_i,
    input nj_pkg::nj_axi_req_t     [NumAxiMon-1:0] axi_req_i,
    input nj_pkg::nj_axi_rsp_t     [NumAxiMon-1:0] axi_rsp_i,
    input logic                                   host_closed_i,
    input logic                                   host_waiting_i,
    input logic                                   dmi_pending_i,
    input logic                    [        15:0] timeout_i,
    input logic                                   mtimecmp_settling_i
);

  logic qacceptn;
  logic qdeny;
  logic sys_rst_n;

  assign sys_rst_n = rst_ni && !sys_rst_req_i;

  nj_power #(
      .Cfg      (Cfg),
      .NumAxiMon(NumAxiMon)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .sys_rst_ni       (sys_rst_n),
      .soc_clk_i        (clk_i),
      .soc_rst_ni       (rst_ni),
      .soc_sys_rst_ni   (sys_rst_n),
      .qreqn_i          (qreqn_i),
      .qacceptn_o       (qacceptn),
      .qdeny_o          (qdeny),
      .qactive_o        (),
      .hart_status_i    (hart_status_i),
      .dma_idle_i       (dma_idle_i),
      .sys_rst_held_i   (sys_rst_held_i),
      .axi_req_i        (axi_req_i),
      .axi_rsp_i        (axi_rsp_i),
      .host_closed_i    (host_closed_i),
      .host_waiting_i   (host_waiting_i),
      .dmi_pending_i    (dmi_pending_i),
      .timeout_i        (timeout_i),
      .soc_host_req_i   ('0),
      .soc_host_rsp_i   ('0),
      .soc_dmi_pending_i(1'b0),
      .soc_face_hold_i  (1'b0),
      .irq_ext_i        ('0),
      .rtc_i            (1'b0),
      .mtimecmp_min_i   ('1),
      .mtimecmp_settling_i(mtimecmp_settling_i),
      .mtime_o          (),
      .host_stop_o      (),
      .dma_launch_stop_o(),
      .evt_deny_o       ()
  );

  // QREQn at the pin: STOPPED to EXIT through the synchronizer (two cycles) and the state
  // register, QACCEPTn one cycle later.
  nj_power_formal_props #(
      .ExitCycles(4)
  ) u_formal_props (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .qreqn_i   (qreqn_i),
      .qacceptn_i(qacceptn),
      .qdeny_i   (qdeny)
  );

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin : proc_init
    init_q <= 1'b0;
  end

  always_comb begin : proc_assume
    if (init_q) assume (!rst_ni);
  end

endmodule
