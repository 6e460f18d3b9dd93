// nj_tech_sram_tp: one-read one-write synchronous SRAM, Words x Width.
//
// Write port: wr_req_i writes wr_data_i to wr_addr_i at the clock edge. Read port:
// rd_req_i reads rd_addr_i; rd_data_o shows the word from the next cycle on, held until
// the next read. A read and a write of the same address in one cycle return the old
// word. Behavioural flops in simulation and for arrays of at most 4,096 bits on ASAP7;
// larger arrays on ASAP7 (NJ_TECH_ASAP7) are tiled from the platform's one-read one-write
// register-file macros by nj_tech_sram_tp_asap7.
module nj_tech_sram_tp #(
    parameter int unsigned Words = 64,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic                 clk_i,
    // write port
    input  logic                 wr_req_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [    Width-1:0] wr_data_i,
    // read port
    input  logic                 rd_req_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    Width-1:0] rd_data_o
);

  if (Words < 2) begin : gen_words_check
    $error("nj_tech_sram_tp: Words must be at least 2");
  end

`ifdef NJ_TECH_ASAP7
  localparam int unsigned MacroMinBits = 4096;
  if (Words * Width > MacroMinBits) begin : gen_macro
    nj_tech_sram_tp_asap7 #(
        .Words(Words),
        .Width(Width)
    ) u_tiles (
        .clk_i    (clk_i),
        .wr_req_i (wr_req_i),
        .wr_addr_i(wr_addr_i),
        .wr_data_i(wr_data_i),
        .rd_req_i (rd_req_i),
        .rd_addr_i(rd_addr_i),
        .rd_data_o(rd_data_o)
    );
  end else begin : gen_flops
`else
  begin : gen_flops
`endif
    logic [Width-1:0] mem_q[Words];
    logic [Width-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin : proc_write
      if (wr_req_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk_i) begin : proc_read
      if (rd_req_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;
  end

endmodule
