// fakeregfile_32x46: simulation model of the ASAP7 platform's one-read one-write register-file macro of
// the same name (32 words x 46 bits), for simulations of routed netlists (the platform
// gives the macro's LEF and Liberty views only).
//
// Write port on wclk: wen_in writes the bits of wdata_in selected by wmask_in to waddr_in.
// Read port on rclk: ren_in puts the word at raddr_in on rdata_out after the edge; rdata_out
// holds otherwise. A read and a write of the same word at one edge of a shared clock read
// the old word. Unknown enables or addresses make the port's result unknown.
module fakeregfile_32x46 (
    input  logic          wclk,
    input  logic          wen_in,
    input  logic [4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    input  logic          rclk,
    input  logic          ren_in,
    input  logic [4:0] raddr_in,
    output logic [45:0] rdata_out
);

  logic [45:0] mem[32];

  always_ff @(posedge wclk) begin : proc_write
    if ($isunknown({wen_in, waddr_in})) begin
      if (wen_in !== 1'b0) begin
        for (int i = 0; i < 32; i++) begin
          mem[i] <= 'x;
        end
      end
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin : proc_read
    if ($isunknown({ren_in, raddr_in})) begin
      rdata_out <= 'x;
    end else if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
