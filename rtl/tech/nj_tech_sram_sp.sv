// nj_tech_sram_sp: single-port synchronous SRAM, Words x Width, no write mask.
//
// One access per cycle: req_i with we_i writes wdata_i to addr_i; req_i without we_i
// reads, and rdata_o shows the word from the next cycle on, held until the next read.
// Simulation: a behavioural array with a fault-injection hook, inject_flip(addr, mask),
// which XORs mask into the stored word at the next clock edge (a write to the same word in
// that cycle wins). ASAP7 (NJ_TECH_ASAP7): arrays over 4,096 bits are tiled from the
// platform's one-port macros by nj_tech_sram_sp_asap7; smaller arrays stay in flops.
module nj_tech_sram_sp #(
    parameter int unsigned Words = 512,
    parameter int unsigned Width = 72,
    localparam int unsigned AddrWidth = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  if (Words < 2) begin : gen_words_check
    $error("nj_tech_sram_sp: Words must be at least 2");
  end

`ifdef NJ_TECH_ASAP7
  localparam int unsigned MacroMinBits = 4096;
  if (Words * Width > MacroMinBits) begin : gen_macro
    nj_tech_sram_sp_asap7 #(
        .Words(Words),
        .Width(Width)
    ) u_tiles (
        .clk_i  (clk_i),
        .req_i  (req_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o)
    );
  end else begin : gen_flops
`else
  begin : gen_flops
`endif
    logic [Width-1:0] mem_q[Words];
    logic [Width-1:0] rdata_q;

`ifndef SYNTHESIS
    // Fault injection: a request toggles flip_req; the clocked block applies it once.
    // flip_armed keeps the random initial state of flip_seen_q from causing a flip.
    logic                 flip_req;
    logic                 flip_armed;
    logic                 flip_seen_q;
    logic [AddrWidth-1:0] flip_addr;
    logic [    Width-1:0] flip_mask;

    initial begin
      flip_req   = 1'b0;
      flip_armed = 1'b0;
    end

    always_ff @(posedge clk_i) begin : proc_flip_seen
      flip_seen_q <= flip_req;
    end
`endif

    always_ff @(posedge clk_i) begin : proc_access
`ifndef SYNTHESIS
      if (flip_armed && (flip_req != flip_seen_q)) begin
        mem_q[flip_addr] <= mem_q[flip_addr] ^ flip_mask;
      end
`endif
      // A write in the same cycle as a flip of the same word wins (it comes later).
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

`ifndef SYNTHESIS
  // Flip the bits set in mask of the word at addr at the next rising clock edge.
  function automatic void inject_flip(logic [AddrWidth-1:0] addr, logic [Width-1:0] mask);
    gen_flops.flip_addr = addr;
    gen_flops.flip_mask = mask;
    gen_flops.flip_req   = !gen_flops.flip_req;
    gen_flops.flip_armed = 1'b1;
  endfunction
`endif

endmodule
