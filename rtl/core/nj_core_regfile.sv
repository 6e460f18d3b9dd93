// nj_core_regfile: integer register file, 31 x 32 flops (x0 reads 0).
//
// Two combinational read ports (decode stage) and two write ports: port 0 for results
// written in execute, port 1 for the late write-back. Writes take effect at the clock edge;
// the decode stage bypasses same-cycle writes itself. The scoreboard guarantees that both
// ports never write the same register in one cycle (port 1 wins if they did). Datapath
// storage without reset.
module nj_core_regfile (
    input  logic        clk_i,
    // read ports
    input  logic [ 4:0] rs1_addr_i,
    output logic [31:0] rs1_data_o,
    input  logic [ 4:0] rs2_addr_i,
    output logic [31:0] rs2_data_o,
    // write port 0 (execute)
    input  logic        wr0_en_i,
    input  logic [ 4:0] wr0_addr_i,
    input  logic [31:0] wr0_data_i,
    // write port 1 (late write-back)
    input  logic        wr1_en_i,
    input  logic [ 4:0] wr1_addr_i,
    input  logic [31:0] wr1_data_i
);

  localparam int unsigned NumRegs = 32;

  logic [31:0] regs_q[NumRegs];

  assign rs1_data_o = (rs1_addr_i == 5'd0) ? 32'd0 : regs_q[rs1_addr_i];
  assign rs2_data_o = (rs2_addr_i == 5'd0) ? 32'd0 : regs_q[rs2_addr_i];

  for (genvar r = 1; r < NumRegs; r++) begin : gen_reg
    logic wr0_hit;
    logic wr1_hit;
    assign wr0_hit = wr0_en_i && (wr0_addr_i == 5'(r));
    assign wr1_hit = wr1_en_i && (wr1_addr_i == 5'(r));
    always_ff @(posedge clk_i) begin : proc_reg
      if (wr1_hit) begin
        regs_q[r] <= wr1_data_i;
      end else if (wr0_hit) begin
        regs_q[r] <= wr0_data_i;
      end
    end
  end

endmodule
