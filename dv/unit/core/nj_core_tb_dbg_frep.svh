// Debug sequence of tb_core around frep and a stuck FP subsystem (+dbg_frep +fp_hold with
// the dbg_frep program; included in the module after nj_core_tb_dbg.svh, whose tasks it
// uses; ports only). Expected values are the debug chapter's: a single step of frep halts
// at the instruction after the body (cause 4); a halt request while execute waits behind
// the FP subsystem (a fence behind an instruction that never completes; a fence, an
// offload, a second frep's body or a second frep without a credit behind a long FREP loop)
// completes with one FP abort (two with the second frep: one per loop), after DbgFrepDrain
// cycles of a busy FP subsystem or at once for an FREP loop, with cause 3 and dpc the
// instruction after the one execute waited with (after the body in a window).
// +dbg_frep_skip=<mask>: bit n skips part n of the program (bench and program agree
// through s11).

localparam int unsigned DbgFrepDrain = 1024;  // the chapter's time-out, cycles
localparam int unsigned DbgFrepAbortMax = 8;  // halt request to the FREP abort, cycles
localparam logic [31:0] DbgFrepHoldInstr = 32'h29ef_0f53;  // fmin.s f30, f30, f30

// Waits for an offload of the stuck instruction (frep = 0) or of a long frep (frep = 1).
task automatic dbg_frep_wait_offload(input bit frep, input string name);
  longint unsigned c0;
  c0 = cyc;
  forever begin
    @(posedge clk);
    if (offload_valid && u_cg.en_latched &&
        (frep ? ((offload_req.instr[6:0] == 7'h2b) && (offload_req.instr[14:13] == 2'b01) &&
                 (offload_req.op_a >= 32'd1000)) : (offload_req.instr == DbgFrepHoldInstr)))
      break;
    if (cyc > c0 + 20000) begin
      dbg_fail($sformatf("%s: offload not seen", name));
      return;
    end
  end
endtask

// Halt request now; measures the cycles to the first FP abort and to halted, checks the
// number of aborts raised, reports dpc and cause in GPRs and resumes.
task automatic dbg_frep_halt(input string name, input int unsigned abort_min,
                             input int unsigned abort_max, input int unsigned aborts,
                             input int unsigned dpc_reg, input int unsigned cause_reg);
  longint unsigned c0;
  longint abort_lat;
  longint unsigned lat;
  int unsigned aborts0;
  logic [31:0] d;
  logic [2:0] cause;
  aborts0 = fp_aborts;
  abort_lat = -1;
  @(posedge clk);
  dbg_req.haltreq <= 1'b1;
  c0 = cyc + 1;
  do begin
    @(posedge clk);
    if (fpss_dbg_abort && (abort_lat < 0)) abort_lat = longint'(cyc - c0);
  end while (!dbg_rsp.halted && (cyc < c0 + 3 * DbgFrepDrain));
  lat = cyc - c0;
  if (!dbg_rsp.halted) begin
    dbg_fail($sformatf("%s: not halted %0d cycles after the halt request", name, lat));
    $display("TEST FAILED: %s: hart not halted", name);
    $fatal(1);
  end
  dbg_req.haltreq <= 1'b0;
  $display("PERF dbg_frep_%s_abort = %0d cycles", name, abort_lat);
  $display("PERF dbg_frep_%s_halt = %0d cycles", name, lat);
  if ((abort_lat < longint'(abort_min)) || (abort_lat > longint'(abort_max)))
    dbg_fail($sformatf("%s: FP abort %0d cycles after the halt request, expected %0d to %0d",
                       name, abort_lat, abort_min, abort_max));
  repeat (4) @(posedge clk);
  if (fp_aborts != aborts0 + aborts)
    dbg_fail($sformatf("%s: %0d FP aborts, expected %0d", name, fp_aborts - aborts0, aborts));
  dbg_csr(1'b0, DbgCsrDcsr, 0, d);
  cause = d[8:6];
  dbg_gpr_wr(cause_reg, 32'(cause));
  dbg_csr(1'b0, DbgCsrDpc, 0, d);
  dbg_gpr_wr(dpc_reg, d);
  $display("%t dbg_frep %s: cause %0d dpc %08h", $time, name, cause, d);
  dbg_resume(lat);
endtask

task automatic dbg_frep_seq();
  logic [31:0] d;
  logic [31:0] dpc;
  bit e;
  longint unsigned lat;
  int unsigned skip;
  int unsigned aborts0;
  skip = 0;
  void'($value$plusargs("dbg_frep_skip=%d", skip));
  @(posedge rst_n);
  repeat (1) @(posedge clk);
  dbg_halt(lat);
  dbg_csr(1'b1, DbgCsrDcsr, 32'h0000_8403, d);  // ebreakm, stopcount
  dbg_resume(lat);
  // bp0: the parts to skip
  dbg_wait_halted(5000);
  dbg_gpr_wr(27, skip);  // s11
  dbg_csr(1'b0, DbgCsrDpc, 0, dpc);
  dbg_csr(1'b1, DbgCsrDpc, dpc + 4, d);
  dbg_resume(lat);
  if (!skip[1]) begin
    // Part 1: bp1, then one step from the frep after it
    dbg_wait_halted(5000);
    aborts0 = fp_aborts;
    dbg_csr(1'b0, DbgCsrDpc, 0, dpc);
    dbg_csr(1'b1, DbgCsrDpc, dpc + 4, d);
    dbg_csr(1'b1, DbgCsrDcsr, 32'h0000_8407, d);  // ebreakm, stopcount, step
    dbg_resume(lat);
    dbg_wait_halted(500);
    dbg_csr(1'b0, DbgCsrDcsr, 0, d);
    dbg_gpr_wr(23, 32'(d[8:6]));  // s7: cause
    $display("%t dbg_frep step: cause %0d", $time, d[8:6]);
    dbg_csr(1'b0, DbgCsrDpc, 0, dpc);
    dbg_gpr_wr(11, dpc);  // a1
    $display("%t dbg_frep step: dpc %08h", $time, dpc);
    dbg_access(DbgRegGpr, 1'b0, 12'd20, 0, d, e);
    dbg_gpr_wr(24, d);  // s8 = s4
    if (fp_aborts != aborts0) dbg_fail("step of frep: FP abort raised");
    dbg_csr(1'b1, DbgCsrDcsr, 32'h0000_8403, d);
    dbg_resume(lat);
  end
  if (!skip[3]) begin
    // Part 3: fence behind an instruction that never completes: the time-out
    dbg_frep_wait_offload(1'b0, "stuck");
    repeat (300) @(posedge clk);
    dbg_frep_halt("stuck", DbgFrepDrain, DbgFrepDrain + 4, 1, 12, 25);  // a2, s9
  end
  if (!skip[4]) begin
    // Part 4: fence behind a long FREP loop: the FREP abort
    dbg_frep_wait_offload(1'b1, "loop_fence");
    repeat (200) @(posedge clk);
    dbg_frep_halt("loop_fence", 1, DbgFrepAbortMax, 1, 13, 26);  // a3, s10
  end
  if (!skip[5]) begin
    // Part 5: an offload waiting for a credit behind a long FREP loop
    dbg_frep_wait_offload(1'b1, "loop_credit");
    repeat (200) @(posedge clk);
    dbg_frep_halt("loop_credit", 1, DbgFrepAbortMax, 1, 14, 19);  // a4, s3
  end
  if (!skip[6]) begin
    // Part 6: a body instruction waiting for a credit behind a long FREP loop
    dbg_frep_wait_offload(1'b1, "loop_window");
    repeat (200) @(posedge clk);
    dbg_frep_halt("loop_window", 1, DbgFrepAbortMax, 1, 15, 18);  // a5, s2
  end
  if (!skip[7]) begin
    // Part 7: a second long frep waiting in execute for a credit: two aborts
    dbg_frep_wait_offload(1'b1, "loop_second");
    repeat (200) @(posedge clk);
    dbg_frep_halt("loop_second", 1, DbgFrepAbortMax, 2, 16, 17);  // a6, a7
  end
endtask

initial begin
  if ($test$plusargs("dbg_frep")) dbg_frep_seq();
end
