// nj_tb_ctl_if: test-bench controls the host program reaches through the host agent: a
// reset request (asserts both cluster resets at once; each is released at an edge of its
// own clock), the external interrupt lines and the cluster cycle count (clk: the cluster
// clock at its source, which runs while the SoC has stopped the cluster's clock). sys_rst_n
// and soc_sys_rst_n are the cluster's system resets (power-on reset or ndmreset), observed;
// soc_drain is the reset sequence's drain mode (SoC domain), observed; host_bridge_waiting
// and drain_rises are the host bridge's probe (nj_tb_host_bridge_probe): its SoC face's AW,
// W and AR (bits 0 to 2) with valid and without ready in the cycle before drain mode last
// rose, and the rises counted.
// rtc_edges counts the rising edges of the cluster's rtc_i input (rtc, driven by the bench).
interface nj_tb_ctl_if (
    input logic clk
);
  logic rst_req;
  logic [7:0] irq_ext;
  longint unsigned cycles;
  logic sys_rst_n;
  logic soc_sys_rst_n;
  logic soc_drain;
  logic [2:0] host_bridge_waiting;
  int unsigned drain_rises;
  logic rtc;
  longint unsigned rtc_edges;

  initial begin
    rst_req = 1'b0;
    irq_ext = '0;
    cycles = 0;
    rtc_edges = 0;
  end

  always @(posedge clk) cycles <= cycles + 1;
  always @(posedge rtc) rtc_edges <= rtc_edges + 1;
endinterface
