// nj_tb_wake_mon: wake-latency monitor of one hart (test bench only, enabled by +wake_mon).
//
// A wake starts in the first cluster cycle in which an enabled interrupt is pending at the
// core complex (irq_pending_i) while the core's clock-gate enable was low in the previous
// cycle (gate_en_i: the core sleeps in a clock-gated WFI). It ends at the hart's next
// integer trace record (trace_valid_i: the interrupt's trap record, the first instruction
// after the wake). Each wake prints "WAKE: hart <h> latency <n> cycles"; at the end of the
// test the largest value is printed as "PERF wake_latency_cycles <n>". With
// +wake_latency_max=<n> a larger latency, or no wake at all, fails the test.
module nj_tb_wake_mon #(
    parameter int unsigned Hart = 0
) (
    input logic clk_i,
    input logic gate_en_i,
    input logic irq_pending_i,
    input logic trace_valid_i
);
  bit enabled;
  bit gate_en_q;
  bit counting;
  int unsigned cycles;
  int unsigned worst;
  int unsigned wakes;
  int unsigned limit;

  initial begin
    enabled = $test$plusargs("wake_mon");
    if (!$value$plusargs("wake_latency_max=%d", limit)) limit = 0;
    gate_en_q = 1'b1;
    counting = 1'b0;
    cycles = 0;
    worst = 0;
    wakes = 0;
  end

  always @(posedge clk_i) begin
    if (enabled) begin
      if (counting) begin
        cycles <= cycles + 1;
        if (trace_valid_i === 1'b1) begin
          counting <= 1'b0;
          wakes <= wakes + 1;
          if (cycles + 1 > worst) worst <= cycles + 1;
          $display("WAKE: hart %0d latency %0d cycles", Hart, cycles + 1);
        end
      end else if (irq_pending_i === 1'b1 && gate_en_q == 1'b0) begin
        counting <= 1'b1;
        cycles <= 0;
      end
      gate_en_q <= (gate_en_i !== 1'b0);
    end
  end

  final begin
    if (enabled) begin
      $display("PERF wake_latency_cycles %0d", worst);
      if (limit != 0 && (wakes == 0 || worst > limit)) begin
        $display("TEST FAILED: hart %0d wake latency %0d cycles above %0d (%0d wakes)", Hart,
                 worst, limit, wakes);
      end
    end
  end
endmodule
