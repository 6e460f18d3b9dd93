// nj_debug_tb_hart: behavioural hart of the debug module bench, the hart side of the debug
// chapter's hart command interface ("Hart command interface", "Debug Mode in the core").
//
// Halts (dcsr.cause 3, dpc written) 1 to halt_dly_max cycles after it sees haltreq high
// while running; resumes 1 to resume_dly_max cycles after each rising resumereq level while
// halted. An abstract access (cmd_valid) is executed once, ack_dly_min to ack_dly_max cycles after
// cmd_valid rises (or when hold_ack_i falls): cmd_ack rises with cmd_err and cmd_rdata and
// is held until cmd_valid falls, then dropped after 0 to 2 cycles. Registers: x0 to x31 (x0
// reads 0), f0 to f31 (Flen bits; a 32-bit access of a 64-bit FPR NaN-boxes), CSRs mstatus,
// misa (writes ignored), mscratch, fcsr, dcsr, dpc, dscratch0 and mhartid (read only);
// every other CSR and a write of a read-only address (bits 11:10 = 11) are refused.
// GPRs and FPRs are not reset (as in the core); everything else is reset by rst_ni (the
// cluster reset). Checks of the debug module's side of the handshake: cmd_valid only while
// halted, not raised while cmd_ack is high, held until cmd_ack, payload stable while valid.
// errors counts violations; halts, resumes and cmds count events.
`timescale 1ns / 1ps
module nj_debug_tb_hart #(
    parameter int unsigned Flen = 32,
    parameter int unsigned HartId = 0
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  nj_pkg::nj_dbg_req_t dbg_req_i,
    output nj_pkg::nj_dbg_rsp_t dbg_rsp_o,
    input  logic                hold_ack_i,
    input  int unsigned         halt_dly_max_i,
    input  int unsigned         ack_dly_min_i,
    input  int unsigned         ack_dly_max_i
);
  import nj_pkg::*;

  localparam logic [31:0] DcsrReset = 32'h4000_0403;
  localparam logic [31:0] MisaValue = 32'h4000_1129;

  logic [31:0] gpr[32];
  logic [63:0] fpr[32];
  logic [31:0] mstatus_q;
  logic [31:0] mscratch_q;
  logic [31:0] fcsr_q;
  logic [31:0] dcsr_q;
  logic [31:0] dpc_q;
  logic [31:0] dscratch0_q;
  logic        halted_q;
  logic        ack_q;
  logic        err_q;
  logic [63:0] rdata_q;
  logic        resumereq_q;
  int          halt_cnt;
  int          resume_cnt;
  int          ack_cnt;
  int          drop_cnt;
  logic        valid_q;
  nj_dbg_req_t req_q;
  int unsigned errors = 0;
  int unsigned halts = 0;
  int unsigned resumes = 0;
  int unsigned cmds = 0;
  int unsigned resume_dly_max = 3;

  initial begin
    for (int i = 0; i < 32; i++) begin
      gpr[i] = 32'h1000_0000 * (HartId + 1) + 32'(i);
      fpr[i] = {32'hffff_ffff, 32'h3f80_0000 + 32'(i) + 32'h100 * HartId};
    end
    gpr[0] = '0;
  end

  function automatic void fail(string msg);
    errors++;
    $display("ERROR hart %0d %0t: %s", HartId, $time, msg);
  endfunction

  // One access: returns {err, rdata} and performs the write.
  task automatic execute(input nj_dbg_req_t r, output logic e, output logic [63:0] d);
    logic [31:0] w;
    e = 1'b0;
    d = '0;
    w = r.cmd_wdata[31:0];
    unique case (r.cmd_kind)
      DbgRegGpr: begin
        d = {32'd0, gpr[r.cmd_regno[4:0]]};
        if (r.cmd_write && r.cmd_regno[4:0] != 0) gpr[r.cmd_regno[4:0]] = w;
      end
      DbgRegFpr: begin
        if (Flen == 64 && r.cmd_wide) begin
          d = fpr[r.cmd_regno[4:0]];
          if (r.cmd_write) fpr[r.cmd_regno[4:0]] = r.cmd_wdata;
        end else begin
          d = {32'd0, fpr[r.cmd_regno[4:0]][31:0]};
          if (r.cmd_write) fpr[r.cmd_regno[4:0]] = {32'hffff_ffff, w};
        end
        if (Flen == 32 && r.cmd_wide) fail("64-bit FPR access at Flen 32");
      end
      DbgRegCsr: begin
        if (r.cmd_write && r.cmd_regno[11:10] == 2'b11) begin
          e = 1'b1;
        end else begin
          unique case (r.cmd_regno)
            12'h300: begin
              d[31:0] = mstatus_q;
              if (r.cmd_write) mstatus_q = w;
            end
            12'h301: d[31:0] = MisaValue;
            12'h340: begin
              d[31:0] = mscratch_q;
              if (r.cmd_write) mscratch_q = w;
            end
            12'h003: begin
              d[31:0] = fcsr_q;
              if (r.cmd_write) fcsr_q = w & 32'hff;
            end
            12'h7b0: begin
              d[31:0] = dcsr_q;
              if (r.cmd_write) dcsr_q = (dcsr_q & ~32'h0000_8404) | (w & 32'h0000_8404);
            end
            12'h7b1: begin
              d[31:0] = dpc_q;
              if (r.cmd_write) dpc_q = w & ~32'h3;
            end
            12'h7b2: begin
              d[31:0] = dscratch0_q;
              if (r.cmd_write) dscratch0_q = w;
            end
            12'hf14: d[31:0] = HartId;
            default: e = 1'b1;
          endcase
        end
      end
      default: e = 1'b1;
    endcase
    if (e) d = '0;
  endtask

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_hart
    logic        e;
    logic [63:0] d;
    int          wait_cnt;
    if (!rst_ni) begin
      halted_q    <= 1'b0;
      ack_q       <= 1'b0;
      err_q       <= 1'b0;
      rdata_q     <= '0;
      resumereq_q <= 1'b0;
      halt_cnt    <= -1;
      resume_cnt  <= -1;
      ack_cnt     <= -1;
      drop_cnt    <= -1;
      valid_q     <= 1'b0;
      req_q       <= '0;
      mstatus_q   <= '0;
      mscratch_q  <= '0;
      fcsr_q      <= '0;
      dcsr_q      <= DcsrReset;
      dpc_q       <= '0;
      dscratch0_q <= '0;
    end else begin
      resumereq_q <= dbg_req_i.resumereq;
      valid_q     <= dbg_req_i.cmd_valid;
      req_q       <= dbg_req_i;
      // Handshake checks on the debug module's outputs.
      if (dbg_req_i.cmd_valid && !halted_q) fail("cmd_valid while not halted");
      if (dbg_req_i.cmd_valid && !valid_q && ack_q) fail("cmd_valid raised while cmd_ack high");
      if (!dbg_req_i.cmd_valid && valid_q && !ack_q && halted_q)
        fail("cmd_valid dropped before cmd_ack");
      if (dbg_req_i.cmd_valid && valid_q &&
          (dbg_req_i.cmd_kind != req_q.cmd_kind || dbg_req_i.cmd_write != req_q.cmd_write ||
           dbg_req_i.cmd_wide != req_q.cmd_wide || dbg_req_i.cmd_regno != req_q.cmd_regno ||
           dbg_req_i.cmd_wdata != req_q.cmd_wdata))
        fail("command payload changed while cmd_valid");
      // Run control.
      if (!halted_q) begin
        if (!dbg_req_i.haltreq) begin
          halt_cnt <= -1;
        end else if (halt_cnt < 0) begin
          halt_cnt <= $urandom_range(halt_dly_max_i > 0 ? halt_dly_max_i - 1 : 0, 0);
        end else if (halt_cnt == 0) begin
          halted_q <= 1'b1;
          halt_cnt <= -1;
          dcsr_q   <= (dcsr_q & ~32'h1c0) | (32'd3 << 6);
          dpc_q    <= 32'h8000_0000 + 32'($urandom_range(255, 0)) * 4;
          halts++;
        end else begin
          halt_cnt <= halt_cnt - 1;
        end
      end else begin
        if (dbg_req_i.resumereq && !resumereq_q && resume_cnt < 0) begin
          resume_cnt <= $urandom_range(resume_dly_max - 1, 0);
        end else if (resume_cnt == 0) begin
          halted_q   <= 1'b0;
          resume_cnt <= -1;
          resumes++;
        end else if (resume_cnt > 0) begin
          resume_cnt <= resume_cnt - 1;
        end
      end
      // Abstract access: executed `wait_cnt` cycles after cmd_valid is first seen (0: in
      // that cycle, so cmd_ack follows cmd_valid by one cycle as in the core).
      if (dbg_req_i.cmd_valid && halted_q && !ack_q) begin
        wait_cnt = (ack_cnt < 0) ? $urandom_range(ack_dly_max_i - 1, ack_dly_min_i - 1) : ack_cnt;
        if (wait_cnt == 0 && !hold_ack_i) begin
          execute(dbg_req_i, e, d);
          ack_q   <= 1'b1;
          err_q   <= e;
          rdata_q <= d;
          ack_cnt <= -1;
          cmds++;
        end else begin
          ack_cnt <= (wait_cnt > 0) ? wait_cnt - 1 : 0;
        end
      end
      if (ack_q && !dbg_req_i.cmd_valid) begin
        if (drop_cnt < 0) begin
          drop_cnt <= $urandom_range(2, 0);
        end else if (drop_cnt == 0) begin
          ack_q    <= 1'b0;
          err_q    <= 1'b0;
          rdata_q  <= '0;
          drop_cnt <= -1;
        end else begin
          drop_cnt <= drop_cnt - 1;
        end
      end
    end
  end

  always_comb begin : proc_rsp
    dbg_rsp_o.halted = halted_q;
    dbg_rsp_o.cmd_ack = ack_q;
    dbg_rsp_o.cmd_err = err_q;
    dbg_rsp_o.cmd_rdata = rdata_q;
  end

endmodule
