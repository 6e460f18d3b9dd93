// nj_fpss_regfile: FP register file, 32 x Flen flops.
//
// Three combinational read ports (rs1, rs2, rs3 of S0) and two write ports: A for FPU
// results, B for FP load responses. A write is visible to reads in the next cycle; S0's
// bypass covers the write cycle. The hazard tracking never lets both ports write one
// register in the same cycle; port A wins if it happens. Datapath: no reset.
module nj_fpss_regfile #(
    parameter int unsigned Flen = 64
) (
    input  logic                 clk_i,
    // read ports
    input  logic [2:0][4:0]      raddr_i,
    output logic [2:0][Flen-1:0] rdata_o,
    // write port A
    input  logic                 we_a_i,
    input  logic [4:0]           waddr_a_i,
    input  logic [Flen-1:0]      wdata_a_i,
    // write port B
    input  logic                 we_b_i,
    input  logic [4:0]           waddr_b_i,
    input  logic [Flen-1:0]      wdata_b_i
);

  logic [Flen-1:0] regs_q[32];

  always_comb begin : proc_read
    for (int unsigned j = 0; j < 3; j++) begin
      rdata_o[j] = regs_q[raddr_i[j]];
    end
  end

  always_ff @(posedge clk_i) begin : proc_write
    for (int unsigned r = 0; r < 32; r++) begin
      if (we_a_i && (waddr_a_i == 5'(r))) begin
        regs_q[r] <= wdata_a_i;
      end else if (we_b_i && (waddr_b_i == 5'(r))) begin
        regs_q[r] <= wdata_b_i;
      end
    end
  end

endmodule
