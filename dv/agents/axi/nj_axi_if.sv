// nj_axi_if: AXI4 signal bundle of one port of nj_cluster, for the test-bench agents.
//
// DW data bits, IW ID bits, 32-bit address. The clock and reset are those of the port's
// domain (SoC clock for every nj_cluster AXI port). The agents drive and sample on the
// rising edge through the clocking-free convention: outputs change with nonblocking
// assignments right after an edge, inputs are read right before the next edge (negedge).
interface nj_axi_if #(
    parameter int unsigned DW = 64,
    parameter int unsigned IW = 8
) (
    input logic clk,
    input logic rst_n
);
  // Write address channel
  logic [IW-1:0] awid;
  logic [31:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic awvalid;
  logic awready;
  // Write data channel
  logic [DW-1:0] wdata;
  logic [DW/8-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  // Write response channel
  logic [IW-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  // Read address channel
  logic [IW-1:0] arid;
  logic [31:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic arvalid;
  logic arready;
  // Read data channel
  logic [IW-1:0] rid;
  logic [DW-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;
endinterface
