// Test control of tb_core (included in the module): program image loading, reset and
// park, bench control registers (interrupt levels), wake-latency measurement, the end of
// the test, and the bench's own checks: offload order and int_result, nothing outstanding
// while the core clock is stopped, no fetch while parked or flushing, instr_retired
// against the trace and the performance events the core does not drive at 0. Included
// rather than instantiated because it drives the bench's signals.

nj_irq_t irq_arm_bits;
longint unsigned irq_arm_ofs;
bit irq_armed;
longint unsigned irq_arm_due;
bit irq_arm_fire;
nj_irq_t irq_set_bits;
longint unsigned irq_set_due;
bit irq_set_pending;
longint unsigned irq_delay;
bit fpidle_irq_en;
logic sleep_q;
longint unsigned gated_cycles;
bit wake_meas;
longint unsigned sleep_rise_cyc;
longint unsigned wake_gated_cycles;
bit wake_gated;
longint unsigned wake_c0;
longint wake_max_gated;
longint wake_max_running;
int wake_count;
logic [31:0] tohost_val;
bit tohost_seen;
string prog;

// Loads <prog>.hex ("address data" words) into the memory models by address.
task automatic load_image();
  int fd;
  string path;
  path = {prog, ".hex"};
  fd = $fopen(path, "r");
  if (fd == 0) begin
    $display("TEST FAILED: cannot open program image %s", path);
    $fatal(1);
  end
  while (!$feof(
      fd
  )) begin
    logic [31:0] a, d;
    if ($fscanf(fd, "%h %h\n", a, d) == 2) begin
      if (a >= TcdmBase && a < TcdmBase + Cfg.TcdmBytes) begin
        int unsigned idx;
        logic [63:0] w;
        idx = (a - TcdmBase) >> 3;
        w = u_tcdm.mem[idx];
        if (a[2]) w[63:32] = d;
        else w[31:0] = d;
        u_tcdm.write_word64(idx, w);
        u_imem.write_word(a, d, 4'hf);
      end else if (a >= PeriphBase && a < PeriphBase + 32'h2000) begin
        u_periph.write_word(a, d, 4'hf);
      end else begin
        u_ext.write_word(a, d, 4'hf);
        u_imem.write_word(a, d, 4'hf);
      end
    end
  end
  $fclose(fd);
endtask

// External-path writes also reach the code memory (code and data share it).
always @(posedge clk) begin
  if (e_wr_valid && e_wr_addr < 32'hE000_0000) u_imem.write_word(e_wr_addr, e_wr_data, 4'hf);
end

// Byte enables of code stores are not tracked by the fetch model: programs that modify
// code store whole words.

// TCDM writes (executed at the grant, as the TCDM model does) also reach the fetch model,
// so code in the TCDM (a program that copies or patches code there) is fetched as written.
always @(posedge clk) begin
  if (rst_n && tcdm_req_valid && tcdm_gnt && tcdm_req.we && tcdm_req.amo == TcdmAmoNone) begin
    for (int h = 0; h < 2; h++) begin
      logic [31:0] a;
      a = TcdmBase + {tcdm_req.addr, 3'b000} + 32'(4 * h);
      if (tcdm_req.be[4*h+:4] != 4'h0)
        u_imem.write_word(a, tcdm_req.wdata[32*h+:32], tcdm_req.be[4*h+:4]);
    end
  end
end

// ---------------------------------------------------------------------------------------
// Interrupt levels
// ---------------------------------------------------------------------------------------
always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    irq <= '0;
    irq_arm_bits = '0;
    irq_arm_ofs = 0;
    irq_armed = 1'b0;
    irq_arm_fire = 1'b0;
    irq_set_pending = 1'b0;
    irq_delay = 0;
    fpidle_irq_en = 1'b0;
    sleep_q <= 1'b0;
  end else begin
    nj_irq_t next;
    next = irq;
    sleep_q <= sleep;
    if (sleep && !sleep_q) sleep_rise_cyc = cyc;
    if (p_wr_valid && p_wr_addr[31:8] == BenchBase[31:8]) begin
      case (p_wr_addr[7:0])
        RegIrqSet: begin
          irq_set_bits = p_wr_data;
          irq_set_due = cyc + irq_delay;
          irq_set_pending = 1'b1;
        end
        RegIrqClr: next &= ~p_wr_data;
        RegIrqDelay: irq_delay = p_wr_data;
        RegIrqArm: begin
            irq_arm_bits = p_wr_data;
            irq_armed = (p_wr_data != 0);
            irq_arm_fire = 1'b0;
          end
        RegIrqArmOfs: irq_arm_ofs = p_wr_data;
        RegFpIdleIrq: fpidle_irq_en = (p_wr_data != 0);
        default: ;
      endcase
    end
    if (irq_set_pending && cyc >= irq_set_due) begin
      next |= irq_set_bits;
      irq_set_pending = 1'b0;
    end
    // Armed levels: sleep_o rose in this cycle (offset 0 raises them at the same edge
    // at which the clock gate's enable falls).
    if (irq_armed && sleep && !sleep_q) begin
      irq_arm_due  = cyc + irq_arm_ofs;
      irq_arm_fire = 1'b1;
      irq_armed    = 1'b0;
    end
    if (irq_arm_fire && cyc >= irq_arm_due) begin
      next |= irq_arm_bits;
      irq_arm_fire = 1'b0;
    end
    // The FP-idle level, as the core complex forms it from the FP subsystem's status.
    if (fpidle_irq_en) next[IrqFpIdle] = fpss_idle;
    // Wake measurement: an enabled level rises while the core sleeps.
    if (sleep && ((irq & irq_enable) == '0) && ((next & irq_enable) != '0) && !wake_meas) begin
      wake_meas  = 1'b1;
      // Suppressed core clock edges so far, this edge included: a level raised at the
      // first suppressed edge arrives in the cycle the gate closes.
      wake_gated_cycles = gated_cycles + longint'(!u_cg.en_latched);
      wake_gated = (wake_gated_cycles > 0);
      wake_c0    = cyc + 1;
    end
    irq <= next;
  end
end

// While the core clock is stopped nothing may be outstanding on its ports: a response
// arriving then would be lost.
int unsigned sleep_errors;
initial sleep_errors = 0;
always @(posedge clk) begin
  if (rst_n && hart_ctrl.run && !u_cg.en_latched &&
      (u_ext.pend_q.size() != 0 || u_periph.pend_q.size() != 0 || u_tcdm.rsp_s1_q.valid ||
       u_tcdm.rsp_o.valid || tcdm_req_valid || ext_req_valid || periph_req_valid)) begin
    sleep_errors++;
    $display("%t core clock stopped with a memory access outstanding", $time);
  end
end

// Fetch is off while parked and while fence.i flushes the instruction caches.
int unsigned fetch_errors;
initial fetch_errors = 0;
always @(posedge clk_core) begin
  if (rst_n && fetch_req.valid && (fetch_flush || status.parked)) begin
    fetch_errors++;
    $display("%t fetch request while %s", $time, fetch_flush ? "flushing" : "parked");
  end
end

// Performance events and status: instr_retired once per committed instruction (trace
// records without trap), the events the core does not drive and status fp_busy are 0.
longint unsigned retired_events;
longint unsigned retired_records;
int unsigned perf_errors;
always @(posedge clk_core or negedge rst_n) begin
  if (!rst_n) begin
    retired_events  <= 0;
    retired_records <= 0;
    perf_errors     <= 0;
  end else begin
    if (perf.instr_retired) retired_events <= retired_events + 1;
    if (trace_int.valid && !trace_int.trap) retired_records <= retired_records + 1;
    if (perf.cycle_active || perf.fpu_busy || perf.stream_stall || perf.bank_conflict ||
        perf.l0_miss || status.fp_busy)
      perf_errors <= perf_errors + 1;
  end
end

// Suppressed core clock edges during the present sleep.
always @(posedge clk or negedge rst_n) begin
  if (!rst_n) gated_cycles <= 0;
  else if (!sleep) gated_cycles <= 0;
  else if (!u_cg.en_latched) gated_cycles <= gated_cycles + 1;
end

// First instruction (not a trap record) after the wake, seen on the core clock: it
// entered execute two core edges before the edge at which the record is sampled.
always @(posedge clk_core) begin
  if (wake_meas && trace_int.valid && !trace_int.trap && trace_int.instr != 32'h1050_0073 &&
        (cyc - 1 > wake_c0)) begin
    longint lat;
    lat = longint'(cyc) - 1 - longint'(wake_c0);
    wake_meas = 1'b0;
    wake_count++;
    $display("wake %0d: level at cycle %0d (sleep_o rose %0d cycles before, %0d core edges",
             wake_count, wake_c0, wake_c0 - sleep_rise_cyc, wake_gated_cycles,
             " suppressed), first instruction %08h in execute %0d cycles later", trace_int.pc, lat);
    if (wake_gated) begin
      if (lat > wake_max_gated) wake_max_gated = lat;
    end else if (lat > wake_max_running) begin
      wake_max_running = lat;
    end
  end
end

// ---------------------------------------------------------------------------------------
// Offload order: every committed FP instruction, FP CSR access and frep is offloaded
// once, in program order, with int_result set exactly for an integer destination.
// ---------------------------------------------------------------------------------------
logic [31:0] fp_commit_q[$];
int unsigned offload_errors;

function automatic bit is_offload(logic [31:0] ins);
  logic [6:0] opc;
  logic [11:0] csr;
  opc = ins[6:0];
  csr = ins[31:20];
  if (opc inside {7'h07, 7'h27, 7'h43, 7'h47, 7'h4b, 7'h4f, 7'h53}) return 1'b1;
  if (opc == 7'h2b && ins[14:13] == 2'b01) return 1'b1;
  if (opc == 7'h73 && ins[13:12] != 2'b00 &&
        csr inside {12'h001, 12'h002, 12'h003, 12'h7c0, 12'h7c1})
    return 1'b1;
  return 1'b0;
endfunction

function automatic bit has_int_result(logic [31:0] ins);
  logic [4:0] f5;
  f5 = ins[31:27];
  if (ins[11:7] == 5'd0) return 1'b0;
  if (ins[6:0] == 7'h73) return 1'b1;
  if (ins[6:0] != 7'h53) return 1'b0;
  return (f5 == 5'b10100) || (f5 == 5'b11000) || (f5 == 5'b11100);
endfunction

always @(posedge clk_core or negedge rst_n) begin
  if (!rst_n) begin
    fp_commit_q.delete();
    offload_errors <= 0;
  end else begin
    if (trace_int.valid && !trace_int.trap && is_offload(trace_int.instr))
      fp_commit_q.push_back(trace_int.instr);
    if (offload_valid) begin
      if (fp_commit_q.size() == 0 || fp_commit_q[0] != offload_req.instr) begin
        offload_errors <= offload_errors + 1;
        $display("%t offload %08h does not match the next committed FP instruction %08h", $time,
                 offload_req.instr, fp_commit_q.size() ? fp_commit_q[0] : 32'h0);
      end else begin
        if (offload_req.int_result != has_int_result(offload_req.instr)) begin
          offload_errors <= offload_errors + 1;
          $display("%t offload %08h: int_result %0b", $time, offload_req.instr,
                   offload_req.int_result);
        end
        void'(fp_commit_q.pop_front());
      end
    end
  end
end

// Commit trace printout for debugging (+trace).
bit print_trace;
initial print_trace = $test$plusargs("trace");
always @(posedge clk_core) begin
  if (print_trace && trace_int.valid)
    $display(
        "%0d %s pc %08h instr %08h rd x%0d %s %08h irq %08h",
        cyc,
        trace_int.trap ? "TRAP  " : "commit",
        trace_int.pc,
        trace_int.instr,
        trace_int.rd,
        trace_int.rd_late ? "late" : (trace_int.rd_we ? "=   " : "    "),
        trace_int.rd_data,
        irq
    );
  if (print_trace && trace_int_wb.valid)
    $display("%0d wb     x%0d = %08h", cyc, trace_int_wb.rd, trace_int_wb.data);
end

// ---------------------------------------------------------------------------------------
// tohost
// ---------------------------------------------------------------------------------------
always @(posedge clk) begin
  if (e_wr_valid && e_wr_addr == ToHost && !tohost_seen) begin
    tohost_seen = 1'b1;
    tohost_val  = e_wr_data;
  end
end

// ---------------------------------------------------------------------------------------
// Sequence
// ---------------------------------------------------------------------------------------
task automatic fail(string why);
  $display("TEST FAILED: %s", why);
  $fatal(1);
endtask

initial begin
  longint unsigned reset_at;
  bit perf_mode;
  int n;
  wake_meas = 1'b0;
  wake_max_gated = -1;
  wake_max_running = -1;
  wake_count = 0;
  tohost_seen = 1'b0;
  if (!$value$plusargs("prog=%s", prog)) fail("no +prog=");
  perf_mode = $test$plusargs("perf");
  ungated = $test$plusargs("ungated");
  imiss_pct = perf_mode ? 0 : 15;
  gnt_pct = perf_mode ? 100 : 60;
  pready_pct = perf_mode ? 100 : 60;
  eready_pct = perf_mode ? 100 : 60;
  plat = perf_mode ? 1 : 6;
  elat = perf_mode ? 1 : 8;
  void'($value$plusargs("imiss=%d", imiss_pct));
  void'($value$plusargs("gnt=%d", gnt_pct));
  void'($value$plusargs("pready=%d", pready_pct));
  void'($value$plusargs("plat=%d", plat));
  void'($value$plusargs("eready=%d", eready_pct));
  void'($value$plusargs("elat=%d", elat));
  timeout = 400000;
  void'($value$plusargs("timeout=%d", timeout));
  reset_at = 0;
  void'($value$plusargs("reset_at=%d", reset_at));
  hart_ctrl = '0;
  rst_clk_en = 1'b0;
  hart_ctrl.boot_addr = BootAddr;
  // A definite falling edge of the asynchronous reset (the initial value is random).
  rst_n = 1'b1;
  #0.2 rst_n = 1'b0;
  repeat (3) @(posedge clk);
  load_image();
  #0.5 rst_n = 1'b1;
  // Parked with the clock gated for a few cycles, then started.
  repeat (5) @(posedge clk);
  if (!status.parked && !$test$plusargs("dbg")) fail("core not parked after reset");
  hart_ctrl.run <= 1'b1;
  if (reset_at != 0) begin
    // Reset under traffic: stop the program in the middle, reload the memories and
    // run it again from the start; the comparison covers only the second run.
    repeat (reset_at) @(posedge clk);
    $display("reset under traffic at cycle %0d", cyc);
    rst_clk_en = 1'b1;
    @(posedge clk);
    #0.5 rst_n = 1'b0;
    hart_ctrl.run = 1'b0;
    tohost_seen = 1'b0;
    repeat (3) @(posedge clk);
    load_image();
    #0.5 rst_n = 1'b1;
    repeat (2) @(posedge clk);
    rst_clk_en = 1'b0;
    repeat (3) @(posedge clk);
    hart_ctrl.run <= 1'b1;
  end
  n = 0;
  while (!tohost_seen && cyc < timeout) @(posedge clk);
  if (!tohost_seen) fail($sformatf("timeout after %0d cycles (pc %08h)", cyc, fetch_req.addr));
  repeat (40) @(posedge clk);
  if (tcdm_perr) fail("TCDM port protocol error (stability, atomic byte enables, hart)");
  if (p_perr) fail("peripheral port protocol error");
  if (e_perr) fail("external port protocol error");
  if (o_perr) fail("offload credits overrun");
  if (dbg_errors != 0) fail($sformatf("%0d debug sequence errors", dbg_errors));
  if (offload_errors != 0) fail($sformatf("%0d offload order errors", offload_errors));
  if (fp_commit_q.size() != 0)
    fail($sformatf("%0d committed FP instructions never offloaded", fp_commit_q.size()));
  if (sb_errors != 0) fail($sformatf("%0d commit trace mismatches", sb_errors));
  if (u_sb.active && !sb_done)
    fail($sformatf("commit trace ended after %0d of %0d expected commits", sb_matched, u_sb.n_exp));
  if (tohost_val != 32'd1)
    fail($sformatf("program reported failure code %0d (tohost %08h)", tohost_val >> 1, tohost_val));
  void'(u_perf.report());
  if (wake_max_running >= 0)
    $display("PERF wake_latency_clock_running = %0d cycles", wake_max_running);
  if (wake_max_gated >= 0 && imiss_pct == 0)
    $display("PERF wake_latency = %0d cycles", wake_max_gated);
  if (wake_max_gated >= 0 && imiss_pct != 0)
    $display("PERF wake_latency_with_fetch_misses = %0d cycles", wake_max_gated);
  if ($test$plusargs("expect_gated_wake") && wake_max_gated < 0)
    fail("no wake from a clock-gated WFI was measured");
  if (imiss_pct == 0 && wake_max_gated > longint'(WakeTarget))
    fail($sformatf("wake latency %0d cycles above the target of %0d", wake_max_gated, WakeTarget));
  if (u_sb.active) $display("commit trace: %0d commits matched Spike", sb_matched);
  $display("cycles %0d, retired %0d, offloads %0d, wakes %0d", cyc, retired_records, num_offloads,
           wake_count);
  $display("TEST PASSED");
  $finish;
end
