// nj_qch_if: the cluster's AMBA Q-channel as the SoC's controller sees it. QREQn is driven in
// the SoC clock domain; QACCEPTn and QDENY come from the cluster clock domain and QACTIVE
// from the SoC clock domain. clk (cluster clock) is used to count latencies.
interface nj_qch_if (
    input logic clk,
    input logic soc_clk,
    input logic rst_n
);
  logic qreqn;
  logic qacceptn;
  logic qdeny;
  logic qactive;
  // Test bench observation: a host-slave response (R or B valid) and the cluster cycle count.
  logic host_rsp_valid;
  longint unsigned cycles;

  initial cycles = 0;
  always @(posedge clk) cycles <= cycles + 1;
endinterface
