// nj_fpss_csr: FP CSRs (fflags, frm, fcsr, nj_ssr, nj_fpstat) and abort control.
//
// S0 executes a CSR access in one cycle (csr_issue_i) once every older FPU operation has
// returned; csr_rdata_o is the old value (combinational) and the read-modify-write of the
// funct3 is applied at the end of that cycle. fflags accumulates FPU result flags. Abort
// sources (nj_fpstat ABORT write, stream error taken by S0, FP load error, rising edge of
// dbg_abort_i) give abort_o in the same cycle and record ABORTED and CAUSE. A stream flush
// (registered pulse flush_o) follows an abort once no FPU operation is in flight, and
// follows a write that clears nj_ssr bit 0. flush_pending_o blocks S0 until the flush has
// reached the stream units. bus_err_o: sticky, set by FP load/store and stream write error
// responses, cleared by an nj_fpstat write with bit 1 (ABORTED) zero. stream_clk_en_o
// (register): nj_ssr set or a flush pending.
module nj_fpss_csr (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // CSR access from S0
    input  logic                    csr_issue_i,
    input  logic [11:0]             csr_addr_i,
    input  logic [1:0]              csr_funct3_i,
    input  logic [31:0]             csr_wdata_i,
    input  logic                    csr_write_i,
    output logic [31:0]             csr_rdata_o,
    // flag accumulation
    input  logic                    flags_valid_i,
    input  nj_fp_pkg::nj_fp_flags_t flags_i,
    // state
    output logic [2:0]              frm_o,
    output logic                    ssr_en_o,
    // abort sources
    input  logic                    stream_err_i,
    input  logic                    ld_err_i,
    input  logic                    st_err_i,
    input  logic                    strm_wr_err_i,
    input  logic                    dbg_abort_i,
    input  logic                    fpu_empty_i,
    // abort and flush
    output logic                    abort_o,
    output logic                    abort_ext_o,
    output logic                    flush_o,
    output logic                    flush_pending_o,
    output logic                    bus_err_o,
    output logic                    stream_clk_en_o
);

  import nj_fpss_pkg::*;

  logic [4:0]  fflags_q;
  logic [4:0]  fflags_d;
  logic [2:0]  frm_q;
  logic [2:0]  frm_d;
  logic        ssr_q;
  logic        ssr_d;
  logic        aborted_q;
  logic        aborted_d;
  logic [2:0]  cause_q;
  logic [2:0]  cause_d;
  logic        bus_err_q;
  logic        bus_err_d;
  logic        dbg_q;
  logic        flush_pend_q;
  logic        flush_pend_d;
  logic        flush_q;
  logic        flush_d;
  logic        stream_clk_en_q;
  logic [31:0] old_val;
  logic [31:0] new_val;
  logic        we;
  logic        abort_sw;
  logic        abort_dbg;
  logic [2:0]  abort_cause;
  logic        ssr_clear;
  logic        flush_fire;

  always_comb begin : proc_read
    unique case (csr_addr_i)
      CsrFflags: old_val = {27'h0, fflags_q};
      CsrFrm: old_val = {29'h0, frm_q};
      CsrFcsr: old_val = {24'h0, frm_q, fflags_q};
      CsrNjSsr: old_val = {31'h0, ssr_q};
      CsrNjFpstat: old_val = {27'h0, cause_q, aborted_q, 1'b0};
      default: old_val = '0;
    endcase
  end

  assign csr_rdata_o = old_val;

  always_comb begin : proc_new_val
    unique case (csr_funct3_i)
      2'b10: new_val = old_val | csr_wdata_i;
      2'b11: new_val = old_val & ~csr_wdata_i;
      default: new_val = csr_wdata_i;
    endcase
  end

  assign we = csr_issue_i && csr_write_i;
  assign abort_sw = we && (csr_addr_i == CsrNjFpstat) && new_val[0];
  assign abort_dbg = dbg_abort_i && !dbg_q;
  assign abort_o = abort_sw || stream_err_i || ld_err_i || abort_dbg;
  assign abort_ext_o = ld_err_i || abort_dbg;

  always_comb begin : proc_abort_cause
    if (stream_err_i) begin
      abort_cause = AbortStream;
    end else if (ld_err_i) begin
      abort_cause = AbortLoad;
    end else if (abort_dbg) begin
      abort_cause = AbortDebug;
    end else begin
      abort_cause = (new_val[4:2] != 3'd0) ? new_val[4:2] : AbortSoftware;
    end
  end

  always_comb begin : proc_csr_next
    fflags_d = fflags_q;
    frm_d = frm_q;
    ssr_d = ssr_q;
    aborted_d = aborted_q;
    cause_d = cause_q;
    bus_err_d = bus_err_q || ld_err_i || st_err_i || strm_wr_err_i;
    if (we) begin
      unique case (csr_addr_i)
        CsrFflags: fflags_d = new_val[4:0];
        CsrFrm: frm_d = new_val[2:0];
        CsrFcsr: begin
          fflags_d = new_val[4:0];
          frm_d = new_val[7:5];
        end
        CsrNjSsr: ssr_d = new_val[0];
        CsrNjFpstat: begin
          aborted_d = new_val[1];
          if (!new_val[1]) begin
            bus_err_d = ld_err_i || st_err_i || strm_wr_err_i;
          end
        end
        default: ;
      endcase
    end
    if (flags_valid_i) begin
      fflags_d = fflags_d | flags_i;
    end
    if (abort_o) begin
      aborted_d = 1'b1;
      cause_d = abort_cause;
    end
  end

  assign ssr_clear = we && (csr_addr_i == CsrNjSsr) && ssr_q && !new_val[0];
  assign flush_fire = flush_pend_q && fpu_empty_i;
  assign flush_pend_d = abort_o || (flush_pend_q && !flush_fire);
  assign flush_d = flush_fire || ssr_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_regs
    if (!rst_ni) begin
      fflags_q <= '0;
      frm_q <= '0;
      ssr_q <= 1'b0;
      aborted_q <= 1'b0;
      cause_q <= '0;
      bus_err_q <= 1'b0;
      dbg_q <= 1'b0;
      flush_pend_q <= 1'b0;
      flush_q <= 1'b0;
      stream_clk_en_q <= 1'b0;
    end else begin
      fflags_q <= fflags_d;
      frm_q <= frm_d;
      ssr_q <= ssr_d;
      aborted_q <= aborted_d;
      cause_q <= cause_d;
      bus_err_q <= bus_err_d;
      dbg_q <= dbg_abort_i;
      flush_pend_q <= flush_pend_d;
      flush_q <= flush_d;
      // The stream clock request as the OR of the three registers' next values.
      stream_clk_en_q <= ssr_d || flush_pend_d || flush_d;
    end
  end

  assign frm_o = frm_q;
  assign ssr_en_o = ssr_q;
  assign flush_o = flush_q;
  assign flush_pending_o = flush_pend_q || flush_q;
  assign bus_err_o = bus_err_q;
  assign stream_clk_en_o = stream_clk_en_q;

endmodule
