// Debug-entry priority sequence of tb_core (+dbg_prio with the dbg_prio program; included
// in the module after nj_core_tb_dbg.svh, whose tasks it uses). A halt request that meets
// an ebreak with dcsr.ebreakm at the same instruction wins (cause 3, dpc = the ebreak),
// whether it rises while the ebreak waits in decode or while it already waits in execute;
// resumed at dpc, the ebreak then enters with cause 1. The expected causes and dpc values
// are the debug chapter's; the bench checks them here and reports them to the program.

localparam logic [31:0] DbgEbreakInstr = 32'h0010_0073;
localparam logic [2:0] DbgPrioCauseEbreak = 3'd1;
localparam logic [2:0] DbgPrioCauseHaltreq = 3'd3;

// Halt request raised now; waits for the halt and drops the request.
task automatic dbg_prio_halt_now();
  dbg_req.haltreq <= 1'b1;
  dbg_wait_halted(2000);
  dbg_req.haltreq <= 1'b0;
endtask

// Reads dcsr.cause and dpc after an entry and checks them against the expectation.
task automatic dbg_prio_entry(input string name, input logic [2:0] exp_cause,
                              input int unsigned cause_reg, input int unsigned dpc_reg,
                              output logic [31:0] dpc);
  logic [31:0] d;
  dbg_csr(1'b0, DbgCsrDcsr, 0, d);
  dbg_csr(1'b0, DbgCsrDpc, 0, dpc);
  $display("%t dbg_prio %s: cause %0d dpc %08h", $time, name, d[8:6], dpc);
  if (d[8:6] != exp_cause) dbg_fail($sformatf("%s: cause %0d, expected %0d", name, d[8:6],
                                              exp_cause));
  dbg_gpr_wr(cause_reg, 32'(d[8:6]));
  dbg_gpr_wr(dpc_reg, dpc);
endtask

// One case: wait for the trigger (A: ebreak in decode behind a stalled execute; B: ebreak
// waiting in execute), raise the halt request, check both entries, skip the ebreak.
task automatic dbg_prio_case(input bit in_execute, input int unsigned cause_reg,
                             input int unsigned dpc_reg);
  logic [31:0] dpc0;
  logic [31:0] dpc1;
  logic [31:0] d;
  longint unsigned lat;
  longint unsigned c0;
  string name;
  name = in_execute ? "B (ebreak in execute)" : "A (ebreak in decode)";
  c0 = cyc;
  forever begin
    @(posedge clk);
    if (in_execute ? (u_core.valid_e_q && (u_core.de_e_q.instr == DbgEbreakInstr) &&
                      !u_core.de_e_q.dbg && u_core.stall_e) :
                     (u_core.id_valid && (u_core.id_instr == DbgEbreakInstr) &&
                      u_core.valid_e_q && u_core.stall_e && !u_core.de_e_q.dbg))
      break;
    if (cyc > c0 + 5000) begin
      dbg_fail($sformatf("%s: trigger not seen", name));
      return;
    end
  end
  dbg_prio_halt_now();
  dbg_prio_entry({name, ", halt request"}, DbgPrioCauseHaltreq, cause_reg, dpc_reg, dpc0);
  dbg_resume(lat);
  dbg_wait_halted(200);
  dbg_prio_entry({name, ", ebreak"}, DbgPrioCauseEbreak, cause_reg + 1, dpc_reg + 1, dpc1);
  if (dpc1 != dpc0) dbg_fail($sformatf("%s: dpc %08h after the halt request, %08h at the ebreak",
                                       name, dpc0, dpc1));
  dbg_csr(1'b1, DbgCsrDpc, dpc1 + 4, d);
  dbg_resume(lat);
endtask

task automatic dbg_prio_seq();
  logic [31:0] d;
  longint unsigned lat;
  @(posedge rst_n);
  repeat (1) @(posedge clk);
  dbg_halt(lat);
  dbg_csr(1'b1, DbgCsrDcsr, 32'h0000_8403, d);  // ebreakm, stopcount
  dbg_resume(lat);
  dbg_prio_case(1'b0, 18, 12);  // s2/s3, a2/a3
  dbg_prio_case(1'b1, 20, 14);  // s4/s5, a4/a5
endtask

initial begin
  if ($test$plusargs("dbg_prio")) dbg_prio_seq();
end
