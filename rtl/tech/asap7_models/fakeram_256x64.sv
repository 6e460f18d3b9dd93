// fakeram_256x64: simulation model of the ASAP7 platform's one-port SRAM macro of the same name
// (256 words x 64 bits), for simulations of routed netlists (the platform gives the macro's
// LEF and Liberty views only).
//
// One access per rising clk edge while ce_in: we_in writes wd_in to addr_in (no write
// mask); otherwise the word at addr_in appears on rd_out after the edge. rd_out holds its
// value through writes and idle cycles, as nj_tech_sram_sp expects. An unknown ce_in, we_in
// or addr_in during an access makes rd_out and, on a write, the whole array unknown.
module fakeram_256x64 (
    input  logic          clk,
    input  logic          ce_in,
    input  logic          we_in,
    input  logic [7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] mem[256];

  always_ff @(posedge clk) begin : proc_access
    if ($isunknown({ce_in, we_in, addr_in})) begin
      rd_out <= 'x;
      if (we_in !== 1'b0) begin
        for (int i = 0; i < 256; i++) begin
          mem[i] <= 'x;
        end
      end
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
