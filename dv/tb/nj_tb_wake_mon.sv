// nj_tb_wake_mon: wake-latency monitor of one hart (test bench only, enabled by +wake_mon).
//
// A wake starts in the first cluster cycle in which an enabled interrupt is pending at the
// core complex (irq_pending_i) while the core's clock-gate enable was low in the previous
// cycle (gate_en_i: the core sleeps in a clock-gated WFI). It ends at the hart's next
// integer trace record (trace_valid_i: the interrupt's trap record for the instruction after
// the wfi, i.e. the interrupt is taken); the record after it (the handler's first
// instruction retiring) is counted too. Each wake prints "WAKE: hart <h> latency <n>
// cycles, handler <m> cycles"; at the end of the test the largest values are printed as
// "PERF wake_latency_cycles <n>" and "PERF wake_to_handler_cycles <m>". With
// +wake_latency_max=<n> a larger wake latency, or no wake at all, fails the test.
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
  bit to_handler;
  int unsigned cycles;
  int unsigned worst;
  int unsigned worst_handler;
  int unsigned first;
  int unsigned wakes;
  int unsigned limit;

  initial begin
    enabled = $test$plusargs("wake_mon");
    if (!$value$plusargs("wake_latency_max=%d", limit)) limit = 0;
    gate_en_q = 1'b1;
    counting = 1'b0;
    to_handler = 1'b0;
    cycles = 0;
    worst = 0;
    worst_handler = 0;
    first = 0;
    wakes = 0;
  end

  always @(posedge clk_i) begin
    if (enabled) begin
      if (to_handler) begin
        cycles <= cycles + 1;
        if (trace_valid_i === 1'b1) begin
          to_handler <= 1'b0;
          if (cycles + 1 > worst_handler) worst_handler <= cycles + 1;
          $display("WAKE: hart %0d latency %0d cycles, handler %0d cycles", Hart, first,
                   cycles + 1);
        end
      end else if (counting) begin
        cycles <= cycles + 1;
        if (trace_valid_i === 1'b1) begin
          counting <= 1'b0;
          to_handler <= 1'b1;
          first <= cycles + 1;
          wakes <= wakes + 1;
          if (cycles + 1 > worst) worst <= cycles + 1;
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
      $display("PERF wake_to_handler_cycles %0d", worst_handler);
      if (limit != 0 && (wakes == 0 || worst > limit)) begin
        $display("TEST FAILED: hart %0d wake latency %0d cycles above %0d (%0d wakes)", Hart,
                 worst, limit, wakes);
      end
    end
  end
endmodule
