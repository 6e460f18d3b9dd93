// nj_tb_dbg_mon: halt-latency monitor of one hart (test bench only, always on).
//
// Counts the cluster cycles from the hart's halt request (dbg_req.haltreq, a register of the
// debug module) rising to the hart reporting halted (dbg_rsp.halted) and prints each as
// "DBG: hart <h> halted <n> cycles after the halt request" (halts without a halt request,
// by ebreak or step, are printed without a latency). At the end of the test the largest
// latency is printed as "PERF dbg_halt_latency_hart<h>_cycles <n>" if the hart was halted.
module nj_tb_dbg_mon #(
    parameter int unsigned Hart = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic haltreq_i,
    input logic halted_i
);
  bit req_q;
  bit halted_q;
  bit counting;
  int unsigned cycles;
  int unsigned worst;
  int unsigned halts;

  initial begin
    req_q = 1'b0;
    halted_q = 1'b0;
    counting = 1'b0;
    cycles = 0;
    worst = 0;
    halts = 0;
  end

  always @(posedge clk_i) begin
    if (rst_ni !== 1'b1) begin
      counting <= 1'b0;
      req_q <= 1'b0;
      halted_q <= 1'b0;
    end else begin
      if (counting) cycles <= cycles + 1;
      if (haltreq_i === 1'b1 && !req_q && halted_i !== 1'b1) begin
        counting <= 1'b1;
        cycles <= 1;
      end
      if (halted_i === 1'b1 && !halted_q) begin
        halts <= halts + 1;
        if (counting) begin
          $display("DBG: hart %0d halted %0d cycles after the halt request", Hart, cycles);
          if (cycles > worst) worst <= cycles;
        end else begin
          $display("DBG: hart %0d halted (no halt request)", Hart);
        end
        counting <= 1'b0;
      end
      req_q <= (haltreq_i === 1'b1);
      halted_q <= (halted_i === 1'b1);
    end
  end

  final begin
    if (worst != 0) $display("PERF dbg_halt_latency_hart%0d_cycles %0d", Hart, worst);
  end
endmodule
