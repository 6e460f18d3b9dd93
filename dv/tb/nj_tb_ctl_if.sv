// nj_tb_ctl_if: test-bench controls the host program reaches through the host agent: a
// reset request (asserts both cluster resets at once; each is released at an edge of its
// own clock), the external interrupt lines and the cluster cycle count.
interface nj_tb_ctl_if (
    input logic clk
);
  logic rst_req;
  logic [7:0] irq_ext;
  longint unsigned cycles;

  initial begin
    rst_req = 1'b0;
    irq_ext = '0;
    cycles = 0;
  end

  always @(posedge clk) cycles <= cycles + 1;
endinterface
