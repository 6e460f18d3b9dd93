// nj_qch_if: the cluster's AMBA Q-channel as the SoC's power and clock controller sees it.
// QREQn is driven in the SoC clock domain; QACCEPTn and QDENY come from the cluster clock
// domain and QACTIVE from the SoC clock domain. clk_free is the cluster clock at its source
// (before the SoC's clock gate), clk the clock the cluster receives; clk_run is the SoC's
// clock-gate enable of the cluster clock, driven by the Q-channel agent (applied glitch-free
// by the test bench at a falling edge of clk_free). The agent samples on clk_free, so it
// keeps working while the cluster clock is stopped; cycles counts clk_free cycles. rst_n is
// the cluster's reset (the device's QACCEPTn and QDENY are low while it is asserted).
interface nj_qch_if (
    input logic clk,
    input logic clk_free,
    input logic soc_clk,
    input logic rst_n
);
  logic qreqn;
  logic qacceptn;
  logic qdeny;
  logic qactive;
  // SoC clock controller: cluster clock enable.
  logic clk_run;
  // Test bench observation: a host-slave response (R or B valid), a DMI response, the
  // control block's drain timeout (QCH_TIMEOUT) and the cluster cycle count.
  logic host_rsp_valid;
  logic dmi_rsp_valid;
  logic [15:0] drain_timeout;
  longint unsigned cycles;

  initial cycles = 0;
  initial clk_run = 1'b1;
  always @(posedge clk_free) cycles <= cycles + 1;
endinterface
