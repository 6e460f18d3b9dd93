// nj_tb_irq_gate_src: interrupt source of the test bench timed to a core's clock gate
// (+irq_gate_src; idle otherwise): an interrupt in the cycle the gate closes, and around it.
//
// The hart's kernel runs rounds of: a marker instruction (+irq_gate_marker, default
// xori x0, x0, 0x5a5), a fixed run of nops and a wfi, so the core's clock-gate enable falls a
// fixed D cycles after the marker's trace record. Two calibration rounds raise no interrupt
// until the gate has closed; they measure D (the second, with the loop in the L0, is used)
// and P, the cycles from the bench driving the external interrupt pin to the interrupt
// reaching the core complex. Each following round raises the pin so that the interrupt
// reaches the core complex at offset k from the predicted cycle of the enable's fall, for k
// from +irq_gate_lo to +irq_gate_hi: negative before it, 0 in it, positive after it.
// Every round checks that the interrupt is taken (a trap record with the external interrupt
// cause within 200 cycles: never lost), lowers the pin at that record, and prints the wake
// latency (cycles from the interrupt at the core complex to the trap record) as
// "PERF irq_gate_wake_cycles_offset_<k>" (m4 for -4, p2 for +2) and the measured offset
// against the enable's actual fall. Counts power.gate_close_irq.offset_<k> into
// cover_counts.txt; an offset not run, a lost interrupt or a calibration that does not hold
// fails the test. Sampled at the falling edge of clk_i; the pin changes there too, and falls
// one cycle after the interrupt's trap record.
module nj_tb_irq_gate_src (
    input  logic        clk_i,
    input  logic        gate_en_i,
    input  logic        irq_cc_i,
    input  logic        trace_valid_i,
    input  logic [31:0] trace_instr_i,
    input  logic        trace_trap_i,
    input  logic [31:0] mcause_i,
    output logic        irq_o
);
  localparam int unsigned CalRounds = 2;
  localparam int unsigned TakeLimit = 200;
  localparam logic [31:0] CauseMei = 32'h8000_000b;

  bit enabled;
  int lo;
  int hi;
  logic [31:0] marker;
  longint unsigned cyc;
  int unsigned errors;
  int unsigned rounds_done;
  int latency[int];
  int measured[int];
  bit closed[int];

  initial begin
    irq_o = 1'b0;
    cyc = 0;
    errors = 0;
    rounds_done = 0;
    enabled = $test$plusargs("irq_gate_src");
    if (!$value$plusargs("irq_gate_lo=%d", lo)) lo = -4;
    if (!$value$plusargs("irq_gate_hi=%d", hi)) hi = 4;
    if (!$value$plusargs("irq_gate_marker=%h", marker)) marker = 32'h5a50_4013;
  end

  always @(posedge clk_i) cyc <= cyc + 1;

  function automatic string off_name(int k);
    return (k < 0) ? $sformatf("m%0d", -k) : $sformatf("p%0d", k);
  endfunction

  function automatic void error(string msg);
    errors++;
    $display("IRQ GATE SOURCE ERROR: %s", msg);
  endfunction

  task automatic wait_marker(output longint unsigned m);
    forever begin
      @(negedge clk_i);
      if (trace_valid_i === 1'b1 && trace_trap_i !== 1'b1 && trace_instr_i === marker) break;
    end
    m = cyc;
  endtask

  // One round: raise the pin at cycle `raise_at` (or, with raise_at = 0, 20 cycles after the
  // gate closed), then wait for the interrupt's trap record. Returns the cycles of the
  // enable's first fall after the marker (0: none before the interrupt arrived), of the
  // interrupt reaching the core complex, of the pin rising and of the trap record.
  task automatic round(input longint unsigned raise_at, output longint unsigned g,
                       output longint unsigned a, output longint unsigned r,
                       output longint unsigned w);
    bit en_q;
    bit raised;
    longint unsigned t0;
    en_q = 1'b1;
    raised = 1'b0;
    t0 = cyc;
    g = 0;
    a = 0;
    r = 0;
    w = 0;
    forever begin
      if (!raised && ((raise_at != 0 && cyc >= raise_at) || (raise_at == 0 && g != 0 &&
                                                              cyc >= g + 20))) begin
        irq_o = 1'b1;
        nj_tb_pkg::nj_sb_ext_irq(1);
        raised = 1'b1;
        r = cyc;
      end
      @(negedge clk_i);
      if (g == 0 && a == 0 && en_q && gate_en_i === 1'b0) g = cyc;
      en_q = (gate_en_i !== 1'b0);
      if (a == 0 && irq_cc_i === 1'b1) a = cyc;
      if (trace_valid_i === 1'b1 && trace_trap_i === 1'b1 && mcause_i === CauseMei) begin
        w = cyc;
        break;
      end
      if (a != 0 && cyc > a + TakeLimit) break;
      if (!raised && raise_at == 0 && g == 0 && cyc > t0 + 100000) break;
    end
    // Lowered one cycle after the trap record: the trace monitor compares the record with
    // the model at the same falling edge, with the line still high.
    @(negedge clk_i);
    irq_o = 1'b0;
    nj_tb_pkg::nj_sb_ext_irq(0);
  endtask

  initial begin : sweep
    longint unsigned m;
    longint unsigned g;
    longint unsigned a;
    longint unsigned r;
    longint unsigned w;
    longint unsigned d = 0;
    longint unsigned p = 0;
    #1;
    if (enabled) begin
      for (int unsigned c = 0; c < CalRounds; c++) begin
        wait_marker(m);
        round(0, g, a, r, w);
        if (g == 0 || a == 0 || w == 0) begin
          error($sformatf("calibration round %0d: gate %0d, interrupt %0d, taken %0d", c, g, a, w));
        end
        $display(
            "IRQ GATE: calibration %0d: enable fell %0d cycles after the marker, pin to core complex %0d cycles, wake %0d cycles",
            c, g - m, a - r, w - a);
        d = g - m;
        p = a - r;
        rounds_done++;
      end
      for (int k = lo; k <= hi; k++) begin
        longint signed lead;
        lead = longint'(d) + longint'(k) - longint'(p);
        wait_marker(m);
        if (lead < 0) begin
          error($sformatf("offset %0d: the marker is only %0d cycles before the gate", k, d));
          lead = 0;
        end
        round(m + longint'(lead), g, a, r, w);
        if (w == 0) error($sformatf("offset %0d: interrupt not taken (lost)", k));
        if (g != 0 && g - m != d) begin
          error($sformatf(
                "offset %0d: enable fell %0d cycles after the marker, calibrated %0d", k, g - m, d
                ));
        end
        latency[k] = int'(w - a);
        measured[k] = int'(longint'(a) - longint'(m + d));
        closed[k] = (g != 0);
        $display(
            "IRQ GATE: offset %0d: interrupt at the core complex %0d cycles from the enable's fall (%s), taken after %0d cycles",
            k, measured[k], closed[k] ? "gate closed" : "gate never closed", latency[k]);
        $display("PERF irq_gate_wake_cycles_offset_%s %0d", off_name(k), latency[k]);
        if (measured[k] != k) begin
          error($sformatf("offset %0d: the interrupt arrived at offset %0d", k, measured[k]));
        end
        rounds_done++;
      end
    end
  end

  final begin
    int fd;
    if (enabled) begin
      fd = $fopen("cover_counts.txt", "a");
      if (fd != 0) begin
        for (int k = lo; k <= hi; k++) begin
          $fdisplay(fd, "power.gate_close_irq.offset_%s %0d", off_name(k), latency.exists(k
                    ) ? 1 : 0);
        end
        $fclose(fd);
      end
      if (errors != 0 || rounds_done != CalRounds + (hi - lo + 1)) begin
        $display("TEST FAILED: interrupt at the clock gate: %0d errors, %0d of %0d rounds", errors,
                 rounds_done, CalRounds + (hi - lo + 1));
      end
    end
  end
endmodule
