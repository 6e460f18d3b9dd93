// nj_irq_if: the cluster's host interrupt lines, sampled in the cluster clock domain.
interface nj_irq_if (
    input logic clk,
    input logic rst_n
);
  logic eoc;
  logic dma;
  logic err;
endinterface
