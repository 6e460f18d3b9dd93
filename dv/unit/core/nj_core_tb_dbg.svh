// Debug sequence of tb_core (included in the module; +dbg_seq with the dbg_seq program): drives
// the core's debug port as the debug module does (levels, four-phase abstract access) and
// checks what the debug chapter specifies; reports halt, resume and access latencies.

localparam logic [11:0] DbgCsrDcsr = 12'h7B0;
localparam logic [11:0] DbgCsrDpc = 12'h7B1;

int unsigned dbg_errors;

task automatic dbg_fail(string why);
  dbg_errors++;
  $display("%t debug sequence: %s", $time, why);
endtask

// One abstract access; returns the read data and the hart's error flag.
task automatic dbg_access(input nj_dbg_reg_kind_e kind, input bit write, input logic [11:0] regno,
                          input logic [31:0] wdata, output logic [31:0] rdata, output bit err);
  longint unsigned c0;
  @(posedge clk);
  dbg_req.cmd_kind <= kind;
  dbg_req.cmd_write <= write;
  dbg_req.cmd_wide <= 1'b0;
  dbg_req.cmd_regno <= regno;
  dbg_req.cmd_wdata <= {32'd0, wdata};
  dbg_req.cmd_valid <= 1'b1;
  c0 = cyc;
  do @(posedge clk); while (!dbg_rsp.cmd_ack && cyc < c0 + 100);
  if (!dbg_rsp.cmd_ack) dbg_fail("no cmd_ack");
  rdata = dbg_rsp.cmd_rdata[31:0];
  err = dbg_rsp.cmd_err;
  dbg_req.cmd_valid <= 1'b0;
  do @(posedge clk); while (dbg_rsp.cmd_ack && cyc < c0 + 200);
endtask

task automatic dbg_gpr_wr(input int unsigned r, input logic [31:0] v);
  logic [31:0] d;
  bit e;
  dbg_access(DbgRegGpr, 1'b1, 12'(r), v, d, e);
  if (e) dbg_fail($sformatf("GPR x%0d write refused", r));
endtask

task automatic dbg_csr(input bit write, input logic [11:0] a, input logic [31:0] v,
                       output logic [31:0] d);
  bit e;
  dbg_access(DbgRegCsr, write, a, v, d, e);
  if (e) dbg_fail($sformatf("CSR %03h access refused", a));
endtask

// Halt request: measured from the level rising to halted.
task automatic dbg_halt(output longint unsigned lat);
  longint unsigned c0;
  @(posedge clk);
  dbg_req.haltreq <= 1'b1;
  c0 = cyc + 1;
  do @(posedge clk); while (!dbg_rsp.halted && cyc < c0 + 2000);
  lat = cyc - c0;
  if (!dbg_rsp.halted) dbg_fail("hart did not halt");
  dbg_req.haltreq <= 1'b0;
endtask

task automatic dbg_wait_halted(input longint unsigned limit);
  longint unsigned c0;
  c0 = cyc;
  while (!dbg_rsp.halted && cyc < c0 + limit) @(posedge clk);
  if (!dbg_rsp.halted) dbg_fail("hart did not enter Debug Mode");
endtask

task automatic dbg_resume(output longint unsigned lat);
  longint unsigned c0;
  @(posedge clk);
  dbg_req.resumereq <= 1'b1;
  c0 = cyc + 1;
  do @(posedge clk); while (dbg_rsp.halted && cyc < c0 + 100);
  lat = cyc - c0;
  if (dbg_rsp.halted) dbg_fail("hart did not resume");
  dbg_req.resumereq <= 1'b0;
endtask

initial begin
  logic [31:0] d;
  logic [31:0] dpc;
  bit e;
  longint unsigned lat;
  longint unsigned c0;
  dbg_errors = 0;
  dbg_req = '0;
  if ($test$plusargs("dbg_seq")) begin
    // 1: halt the parked hart right after reset
    @(posedge rst_n);
    repeat (1) @(posedge clk);
    dbg_halt(lat);
    $display("PERF dbg_halt_parked = %0d cycles", lat);
    dbg_csr(1'b0, DbgCsrDpc, 0, d);
    if (d != BootAddr) dbg_fail($sformatf("parked halt: dpc %08h", d));
    dbg_csr(1'b0, DbgCsrDcsr, 0, d);
    if (d != 32'h4000_04c3) dbg_fail($sformatf("parked halt: dcsr %08h", d));
    dbg_resume(lat);
    // 2: halt request on the spinning loop
    repeat (300) @(posedge clk);
    dbg_halt(lat);
    $display("PERF dbg_halt_latency = %0d cycles", lat);
    dbg_csr(1'b0, DbgCsrDcsr, 0, d);
    dbg_gpr_wr(21, 32'(d[8:6]));  // s5: cause
    c0 = cyc;
    dbg_csr(1'b0, 12'h301, 0, d);  // misa
    $display("PERF dbg_access_gpr_csr = %0d cycles", cyc - c0);
    dbg_gpr_wr(20, d);  // s4
    dbg_gpr_wr(8, 32'h55);  // s0 ends the loop
    dbg_access(DbgRegGpr, 1'b0, 12'd8, 0, d, e);
    if (d != 32'h55) dbg_fail($sformatf("GPR read back %08h", d));
    dbg_access(DbgRegGpr, 1'b0, 12'd0, 0, d, e);
    if (d != 0) dbg_fail("x0 reads non-zero");
    dbg_access(DbgRegCsr, 1'b0, 12'h7B3, 0, d, e);
    if (!e) dbg_fail("dscratch1 accepted");
    dbg_access(DbgRegCsr, 1'b1, 12'hF14, 0, d, e);
    if (!e) dbg_fail("write of mhartid accepted");
    dbg_access(DbgRegCsr, 1'b1, 12'h7B2, 32'hcafe_f00d, d, e);
    dbg_access(DbgRegCsr, 1'b0, 12'h7B2, 0, d, e);
    if (d != 32'hcafe_f00d) dbg_fail("dscratch0 read back");
    dbg_csr(1'b1, DbgCsrDcsr, 32'h0000_8403, d);  // ebreakm, stopcount
    dbg_resume(lat);
    $display("PERF dbg_resume_latency = %0d cycles", lat);
    // 3: ebreak enters Debug Mode; then one step
    dbg_wait_halted(5000);
    dbg_csr(1'b0, DbgCsrDcsr, 0, d);
    dbg_gpr_wr(22, 32'(d[8:6]));  // s6: cause
    dbg_csr(1'b0, DbgCsrDpc, 0, dpc);
    dbg_gpr_wr(10, dpc);  // a0
    dbg_csr(1'b1, DbgCsrDpc, dpc + 4, d);
    dbg_csr(1'b1, DbgCsrDcsr, 32'h0000_8407, d);  // step
    dbg_resume(lat);
    dbg_wait_halted(200);
    dbg_csr(1'b0, DbgCsrDcsr, 0, d);
    dbg_gpr_wr(23, 32'(d[8:6]));  // s7: cause
    dbg_csr(1'b0, DbgCsrDpc, 0, dpc);
    dbg_gpr_wr(11, dpc);  // a1
    dbg_access(DbgRegGpr, 1'b0, 12'd18, 0, d, e);
    dbg_gpr_wr(24, d);  // s8 = s2
    dbg_csr(1'b1, DbgCsrDcsr, 32'h0000_0403, d);
    dbg_resume(lat);
    // 4: halt in WFI (the clock is gated there)
    c0 = cyc;
    while (!(sleep && !u_cg.en_latched) && cyc < c0 + 5000) @(posedge clk);
    repeat (10) @(posedge clk);
    dbg_halt(lat);
    $display("PERF dbg_halt_from_wfi = %0d cycles", lat);
    dbg_csr(1'b0, DbgCsrDcsr, 0, d);
    dbg_gpr_wr(25, 32'(d[8:6]));  // s9
    dbg_csr(1'b0, DbgCsrDpc, 0, dpc);
    dbg_gpr_wr(12, dpc);  // a2
    dbg_resume(lat);
  end
end
