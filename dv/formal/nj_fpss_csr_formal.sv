// nj_fpss_csr_formal: proof harness of the FP CSRs and abort control nj_fpss_csr for
// SymbiYosys.
//
// Every input is free (CSR accesses of any address, write data and write flag, flags,
// abort and error sources, dbg_abort_i as any level sequence, fpu_empty_i) except that a
// CSR access carries a CSR funct3 (low bits 01, 10 or 11; the immediate forms have the same
// low bits). Reset is asserted in the first cycle and may be asserted again at any time.
// The harness holds a reference model of the registers written from the FP subsystem and
// custom instruction chapters (CSR numbers and fields as those chapters give them). Proved:
// csr_rdata_o is the old value of the addressed CSR (0 for any other number); the write of
// the funct3 (write, set, clear) applied at the end of the cycle, nothing written without
// csr_write_i; fflags accumulates the result flags (ORed after a same-cycle write); a
// software abort (nj_fpstat write with ABORT), a stream error, a load error and a rising
// edge of dbg_abort_i give abort_o in the same cycle (abort_ext_o for the last two) and
// ABORTED set with CAUSE (2 stream, then 3 load, then 4 debug, then the written CAUSE or 1)
// in the next; a flush pulse one cycle after the first cycle, after an abort, with
// fpu_empty_i, and one cycle after a write that clears nj_ssr bit 0; flush_pending_o from
// the abort to the pulse; bus_err_o sticky from an error, cleared by an nj_fpstat write with
// bit 1 zero unless an error comes in the same cycle; stream_clk_en_o as nj_ssr or a flush
// pending. Without FORMAL the same properties are concurrent assertions.
module nj_fpss_csr_formal (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    csr_issue_i,
    input logic [            11:0] csr_addr_i,
    input logic [             1:0] csr_funct3_i,
    input logic [            31:0] csr_wdata_i,
    input logic                    csr_write_i,
    input logic                    flags_valid_i,
    input nj_fp_pkg::nj_fp_flags_t flags_i,
    input logic                    stream_err_i,
    input logic                    ld_err_i,
    input logic                    st_err_i,
    input logic                    strm_wr_err_i,
    input logic                    dbg_abort_i,
    input logic                    fpu_empty_i
);

  // CSR numbers and nj_fpstat CAUSE codes (custom instruction chapter).
  localparam logic [11:0] AddrFflags = 12'h001;
  localparam logic [11:0] AddrFrm = 12'h002;
  localparam logic [11:0] AddrFcsr = 12'h003;
  localparam logic [11:0] AddrSsr = 12'h7c0;
  localparam logic [11:0] AddrFpstat = 12'h7c1;
  localparam logic [2:0] CauseSoftware = 3'd1;
  localparam logic [2:0] CauseStream = 3'd2;
  localparam logic [2:0] CauseLoad = 3'd3;
  localparam logic [2:0] CauseDebug = 3'd4;

  logic [31:0] rdata;
  logic [ 2:0] frm;
  logic        ssr_en;
  logic        abort;
  logic        abort_ext;
  logic        flush;
  logic        flush_pending;
  logic        bus_err;
  logic        stream_clk_en;

  nj_fpss_csr u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .csr_issue_i    (csr_issue_i),
      .csr_addr_i     (csr_addr_i),
      .csr_funct3_i   (csr_funct3_i),
      .csr_wdata_i    (csr_wdata_i),
      .csr_write_i    (csr_write_i),
      .csr_rdata_o    (rdata),
      .flags_valid_i  (flags_valid_i),
      .flags_i        (flags_i),
      .frm_o          (frm),
      .ssr_en_o       (ssr_en),
      .stream_err_i   (stream_err_i),
      .ld_err_i       (ld_err_i),
      .st_err_i       (st_err_i),
      .strm_wr_err_i  (strm_wr_err_i),
      .dbg_abort_i    (dbg_abort_i),
      .fpu_empty_i    (fpu_empty_i),
      .abort_o        (abort),
      .abort_ext_o    (abort_ext),
      .flush_o        (flush),
      .flush_pending_o(flush_pending),
      .bus_err_o      (bus_err),
      .stream_clk_en_o(stream_clk_en)
  );

  // Reference model.
  logic [4:0] ref_fflags_q;
  logic [2:0] ref_frm_q;
  logic       ref_ssr_q;
  logic       ref_aborted_q;
  logic [2:0] ref_cause_q;
  logic       ref_bus_err_q;
  logic       ref_dbg_q;  // dbg_abort_i in the previous cycle
  logic       ref_pend_q;  // an abort waits for its flush
  logic       ref_flush_q;

  logic [31:0] ref_old;
  logic [31:0] ref_new;
  logic        ref_we;
  logic        ref_abort_sw;
  logic        ref_abort_dbg;
  logic        ref_abort;
  logic [ 2:0] ref_cause;
  logic        ref_err;

  always_comb begin : proc_ref_read
    ref_old = '0;
    if (csr_addr_i == AddrFflags) ref_old[4:0] = ref_fflags_q;
    if (csr_addr_i == AddrFrm) ref_old[2:0] = ref_frm_q;
    if (csr_addr_i == AddrFcsr) ref_old[7:0] = {ref_frm_q, ref_fflags_q};
    if (csr_addr_i == AddrSsr) ref_old[0] = ref_ssr_q;
    if (csr_addr_i == AddrFpstat) ref_old[4:0] = {ref_cause_q, ref_aborted_q, 1'b0};
  end

  // csrrw, csrrs, csrrc (funct3 low bits 01, 10, 11).
  always_comb begin : proc_ref_write
    if (csr_funct3_i == 2'b10) begin
      ref_new = ref_old | csr_wdata_i;
    end else if (csr_funct3_i == 2'b11) begin
      ref_new = ref_old & ~csr_wdata_i;
    end else begin
      ref_new = csr_wdata_i;
    end
  end

  assign ref_we = csr_issue_i && csr_write_i;
  assign ref_abort_sw = ref_we && (csr_addr_i == AddrFpstat) && ref_new[0];
  assign ref_abort_dbg = dbg_abort_i && !ref_dbg_q;
  assign ref_abort = ref_abort_sw || stream_err_i || ld_err_i || ref_abort_dbg;
  assign ref_err = ld_err_i || st_err_i || strm_wr_err_i;

  always_comb begin : proc_ref_cause
    if (stream_err_i) begin
      ref_cause = CauseStream;
    end else if (ld_err_i) begin
      ref_cause = CauseLoad;
    end else if (ref_abort_dbg) begin
      ref_cause = CauseDebug;
    end else if (ref_new[4:2] != 3'd0) begin
      ref_cause = ref_new[4:2];
    end else begin
      ref_cause = CauseSoftware;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ref_regs
    if (!rst_ni) begin
      ref_fflags_q  <= '0;
      ref_frm_q     <= '0;
      ref_ssr_q     <= 1'b0;
      ref_aborted_q <= 1'b0;
      ref_cause_q   <= '0;
      ref_bus_err_q <= 1'b0;
      ref_dbg_q     <= 1'b0;
      ref_pend_q    <= 1'b0;
      ref_flush_q   <= 1'b0;
    end else begin
      ref_dbg_q <= dbg_abort_i;
      ref_fflags_q <= (flags_valid_i ? flags_i : 5'd0) |
          ((ref_we && (csr_addr_i == AddrFflags || csr_addr_i == AddrFcsr)) ? ref_new[4:0] :
                                                                             ref_fflags_q);
      if (ref_we && (csr_addr_i == AddrFrm)) ref_frm_q <= ref_new[2:0];
      if (ref_we && (csr_addr_i == AddrFcsr)) ref_frm_q <= ref_new[7:5];
      if (ref_we && (csr_addr_i == AddrSsr)) ref_ssr_q <= ref_new[0];
      if (ref_abort) begin
        ref_aborted_q <= 1'b1;
        ref_cause_q   <= ref_cause;
      end else if (ref_we && (csr_addr_i == AddrFpstat)) begin
        ref_aborted_q <= ref_new[1];
      end
      if (ref_we && (csr_addr_i == AddrFpstat) && !ref_new[1]) begin
        ref_bus_err_q <= ref_err;
      end else begin
        ref_bus_err_q <= ref_bus_err_q || ref_err;
      end
      ref_pend_q  <= ref_abort || (ref_pend_q && !fpu_empty_i);
      ref_flush_q <= (ref_pend_q && fpu_empty_i) ||
          (ref_we && (csr_addr_i == AddrSsr) && ref_ssr_q && !ref_new[0]);
    end
  end

  logic env_ok;
  assign env_ok = !csr_issue_i || (csr_funct3_i != 2'b00);

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin : proc_init
    init_q <= 1'b0;
  end

  always_comb begin : proc_assume
    if (init_q) assume (!rst_ni);
    if (rst_ni) assume (env_ok);
  end

  always_comb begin : proc_assert
    if (rst_ni && !init_q) begin
      assert (rdata == ref_old);
      assert (frm == ref_frm_q);
      assert (ssr_en == ref_ssr_q);
      assert (abort == ref_abort);
      assert (abort_ext == (ld_err_i || ref_abort_dbg));
      assert (flush == ref_flush_q);
      assert (flush_pending == (ref_pend_q || ref_flush_q));
      assert (bus_err == ref_bus_err_q);
      assert (stream_clk_en == (ref_ssr_q || ref_pend_q || ref_flush_q));
      // Lemmas: the state no read shows this cycle.
      assert (u_dut.fflags_q == ref_fflags_q);
      assert ((u_dut.aborted_q == ref_aborted_q) && (u_dut.cause_q == ref_cause_q));
      assert (u_dut.dbg_q == ref_dbg_q);
    end
  end

  always_comb begin : proc_cover
    if (rst_ni && !init_q) begin
      cover (ref_abort_sw && ref_new[4:2] == 3'd5 && flags_valid_i);
      cover (ref_pend_q && !fpu_empty_i && ref_abort);
      cover (ref_flush_q && ref_pend_q);
      cover (ref_we && csr_addr_i == AddrFpstat && !ref_new[1] && ref_bus_err_q && st_err_i);
      cover (ref_we && csr_addr_i == AddrFcsr && csr_funct3_i == 2'b11 && flags_valid_i &&
             ref_fflags_q != '0);
      cover (ref_abort_dbg && ld_err_i);
    end
  end
`else
  a_env :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_ok);

  a_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rdata == ref_old);

  a_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      frm == ref_frm_q && ssr_en == ref_ssr_q && u_dut.fflags_q == ref_fflags_q &&
      u_dut.aborted_q == ref_aborted_q && u_dut.cause_q == ref_cause_q &&
      u_dut.dbg_q == ref_dbg_q);

  a_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort == ref_abort && abort_ext == (ld_err_i || ref_abort_dbg));

  a_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush == ref_flush_q && flush_pending == (ref_pend_q || ref_flush_q));

  a_bus_err :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bus_err == ref_bus_err_q);

  a_stream_clk_en :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stream_clk_en == (ref_ssr_q || ref_pend_q || ref_flush_q));
`endif

endmodule
