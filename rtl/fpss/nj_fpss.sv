// nj_fpss: FP subsystem of one core complex.
//
// Input queue (Cfg.OffloadDepth entries, one credit_return pulse per freed entry), sequencer
// with the repetition buffer, issue stage S0, FPU request register S1, nj_fpu (on the gated
// FPU clock), FP register file, in-flight write tracking, FP LSU (TCDM master shared with the
// core's data port by the core complex), write-back, FP CSRs and abort control, sync path
// to the core (two-entry skid buffer), status and trace. Streams connect through the strm_*
// ports (stream chapter). Latency: offload to FPU acceptance three cycles (queue, S0, S1)
// when nothing waits; dependent FMA four cycles after its producer. Handshakes: offload by
// credits; sync valid/ready; TCDM req/gnt with fixed-latency response; all outputs to other
// units leave registers except the stream pop/reserve strobes, which are the FIFO handshake
// of the stream units (stream chapter). Debug (halted core, FP subsystem idle): the core's
// debug port reads or writes one FP register or FP CSR per valid cycle; read data is in
// dbg_fp_rdata_o (a register) in the next cycle.
module nj_fpss #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    localparam int unsigned NumStreams = Cfg.NumStreams
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             clk_fpu_i,
    output logic                             fpu_clk_en_o,
    input  logic [2:0]                       hart_idx_i,
    // offload from the core
    input  logic                             offload_valid_i,
    input  nj_pkg::nj_offload_req_t          offload_req_i,
    output logic                             offload_credit_o,
    // sync path to the core
    output logic                             sync_valid_o,
    output nj_pkg::nj_sync_rsp_t             sync_rsp_o,
    input  logic                             sync_ready_i,
    // status to the core
    output logic                             fpss_idle_o,
    output logic                             streams_drained_o,
    output logic                             caq_pop_o,
    output logic [nj_pkg::CaqCntWidth-1:0]   caq_discard_cnt_o,
    output logic                             bus_err_o,
    input  logic                             dbg_abort_i,
    output logic                             frep_active_o,     // sequencer holds a loop
    input  nj_pkg::nj_fp_dbg_req_t           dbg_fp_req_i,
    output logic [63:0]                      dbg_fp_rdata_o,
    // TCDM master (FP LSU)
    output logic                             tcdm_req_valid_o,
    output nj_pkg::nj_tcdm_req_t             tcdm_req_o,
    input  logic                             tcdm_gnt_i,
    input  nj_pkg::nj_tcdm_rsp_t             tcdm_rsp_i,
    // stream units
    input  logic [NumStreams-1:0]            strm_rd_valid_i,
    input  logic [NumStreams-1:0][63:0]      strm_rd_data_i,
    input  logic [NumStreams-1:0]            strm_rd_err_i,
    output logic [NumStreams-1:0]            strm_rd_pop_o,
    input  logic [NumStreams-1:0]            strm_wr_ready_i,
    output logic [NumStreams-1:0]            strm_wr_reserve_o,
    output logic [NumStreams-1:0]            strm_wr_push_o,
    output logic [NumStreams-1:0][63:0]      strm_wr_data_o,
    input  logic [NumStreams-1:0]            strm_drained_i,
    input  logic [NumStreams-1:0]            strm_wr_err_i,
    output logic                             strm_flush_o,
    output logic                             stream_clk_en_o,
    // performance events
    output logic                             perf_fpu_busy_o,
    output logic                             perf_stream_stall_o,
    // FP commit trace
    output nj_pkg::nj_trace_fp_issue_t       trace_fp_issue_o,
    output nj_pkg::nj_trace_fp_wb_t          trace_fp_wb_o
);

  import nj_pkg::*;
  import nj_fp_pkg::*;
  import nj_fpss_pkg::*;

  localparam int unsigned Flen = Cfg.Flen;
  localparam int unsigned QCntWidth = $clog2(Cfg.OffloadDepth + 1);

  if (!nj_cfg_pkg::cfg_check(Cfg)) begin : gen_cfg_check
    $error("nj_fpss: invalid configuration");
  end

  // Input queue.
  logic                        q_valid;
  nj_offload_req_t             q_data;
  logic                        q_pop;
  logic [QCntWidth-1:0]        q_count;
  logic                        credit_q;
  // Sequencer to S0.
  logic                        seq_load;
  logic [31:0]                 seq_instr;
  logic [31:0]                 seq_op_a;
  logic                        seq_int_result;
  logic                        seq_discard;
  logic                        seq_idle;
  nj_fpss_dec_t                seq_dec;
  logic                        s0_ready;
  logic                        s0_valid;
  // Register file and hazards.
  logic [2:0][4:0]             rf_raddr;
  logic [2:0][Flen-1:0]        rf_rdata;
  logic [31:0]                 pending;
  logic                        pend_set;
  logic [4:0]                  pend_set_rd;
  logic                        pend_skip;
  logic                        wb_a_eff;
  logic                        wb_a_skip;
  logic                        wb_a_fp;
  logic                        wb_a_we;
  logic [4:0]                  wb_a_rd;
  logic [Flen-1:0]             wb_a_data;
  logic                        wb_b_we;
  logic [4:0]                  wb_b_rd;
  logic [Flen-1:0]             wb_b_data;
  logic                        lsu_pend_clr;
  // S1 and FPU.
  logic                        s1_free;
  logic                        s1_load;
  nj_fpu_req_t                 s1_req;
  logic [2:0]                  s1_fwd;
  logic [2:0][1:0]             s1_fwd_mode;
  logic                        acc_valid;
  logic [4:0]                  acc_rd;
  logic                        acc_box;
  logic                        s1_valid;
  logic                        s1_accept;
  logic [3:0]                  fpu_inflight;
  logic                        fpu_in_valid;
  logic                        fpu_in_ready;
  nj_fpu_req_t                 fpu_in_req;
  logic [2:0]                  fpu_in_fwd;
  logic [2:0][1:0]             fpu_in_fwd_mode;
  logic                        fpu_out_valid;
  nj_fpu_rsp_t                 fpu_out_rsp;
  logic [NumStreams-1:0]       fpu_out_strm_push;
  logic                        fpu_busy;
  // LSU.
  logic                        lsu_ready;
  logic                        lsu_valid;
  logic                        lsu_store;
  logic                        lsu_double;
  logic [31:0]                 lsu_addr;
  logic [63:0]                 lsu_wdata;
  logic [4:0]                  lsu_rd;
  logic                        lsu_box;
  logic                        lsu_ld_err;
  logic                        lsu_st_err;
  logic                        lsu_idle;
  // Sync.
  logic                        issue_sync_push;
  nj_sync_rsp_t                issue_sync_rsp;
  logic                        wb_int_valid;
  logic                        wb_strm_valid;
  logic                        int_rd_push;
  logic [4:0]                  int_rd_head;
  logic [4:0]                  int_rd_new;
  nj_sync_rsp_t                wb_int_rsp;
  logic                        sync_pop;
  logic [1:0]                  int_inflight;
  logic [1:0]                  sync_used;
  // CSR and abort.
  logic [2:0]                  frm;
  logic                        ssr_en;
  logic                        csr_issue;
  logic [11:0]                 csr_addr;
  logic [1:0]                  csr_funct3;
  logic [31:0]                 csr_wdata;
  logic                        csr_write;
  logic [31:0]                 csr_rdata;
  logic                        flags_valid;
  nj_fp_flags_t                flags;
  logic                        stream_err;
  logic                        s0_mem_discard;
  logic                        seq_mem_discard;
  logic [CaqCntWidth-1:0]      mem_disc_pend_q;
  logic [CaqCntWidth-1:0]      mem_disc_cnt_q;
  logic                        abort;
  logic                        abort_ext;
  logic                        flush_pending;
  // Status.
  logic                        idle_d;
  logic                        idle_q;
  logic                        drained_q;
  logic                        perf_fpu_busy_q;
  logic                        trace_overflow;
  // Debug port.
  logic                        dbg_fpr_rd;
  logic                        dbg_fpr_we;
  logic                        dbg_csr;
  logic [2:0][4:0]             rf_raddr_mux;
  logic                        rf_we_b;
  logic [4:0]                  rf_waddr_b;
  logic [Flen-1:0]             rf_wdata_b;
  logic                        csr_issue_mux;
  logic [11:0]                 csr_addr_mux;
  logic [1:0]                  csr_funct3_mux;
  logic [31:0]                 csr_wdata_mux;
  logic                        csr_write_mux;
  logic                        frep_active_q;
  logic [63:0]                 dbg_rdata_q;

  // -------------------------------------------------------------------------------------
  // Input queue and credits.
  // -------------------------------------------------------------------------------------
  nj_fifo #(
      .data_t     (nj_offload_req_t),
      .Depth      (Cfg.OffloadDepth),
      .FallThrough(1'b0)
  ) u_in_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(offload_valid_i),
      .push_ready_o(),
      .push_data_i (offload_req_i),
      .pop_valid_o (q_valid),
      .pop_ready_i (q_pop),
      .pop_data_o  (q_data),
      .count_o     (q_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_credit_reg
    if (!rst_ni) begin
      credit_q <= 1'b0;
    end else begin
      credit_q <= q_pop && q_valid;
    end
  end

  assign offload_credit_o = credit_q;

  // -------------------------------------------------------------------------------------
  // Sequencer, decode and issue.
  // -------------------------------------------------------------------------------------
  nj_fpss_seq #(
      .Cfg(Cfg)
  ) u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .q_valid_i      (q_valid),
      .q_data_i       (q_data),
      .q_count_i      (q_count),
      .q_push_i       (offload_valid_i),
      .q_pop_o        (q_pop),
      .abort_i        (abort),
      .s0_ready_i     (s0_ready),
      .s0_valid_o     (seq_load),
      .s0_instr_o     (seq_instr),
      .s0_op_a_o      (seq_op_a),
      .s0_int_result_o(seq_int_result),
      .s0_discard_o   (seq_discard),
      .idle_o         (seq_idle)
  );

  assign seq_dec = decode(seq_instr, seq_op_a, seq_int_result, Flen == 64);

  nj_fpss_issue #(
      .Cfg(Cfg)
  ) u_issue (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .seq_load_i         (seq_load),
      .seq_dec_i          (seq_dec),
      .seq_discard_i      (seq_discard),
      .s0_ready_o         (s0_ready),
      .rf_raddr_o         (rf_raddr),
      .rf_rdata_i         (rf_rdata),
      .pending_i          (pending),
      .pend_set_o         (pend_set),
      .pend_set_rd_o      (pend_set_rd),
      .pend_skip_o        (pend_skip),
      .wb_a_we_i          (wb_a_eff),
      .wb_a_valid_i       (fpu_out_valid),
      .wb_a_fp_i          (wb_a_fp),
      .wb_a_rd_i          (wb_a_rd),
      .wb_a_data_i        (wb_a_data),
      .wb_b_we_i          (wb_b_we),
      .wb_b_rd_i          (wb_b_rd),
      .wb_b_data_i        (wb_b_data),
      .s1_free_i          (s1_free),
      .acc_fwd_valid_i    (acc_valid),
      .acc_fwd_rd_i       (acc_rd),
      .acc_fwd_box_i      (acc_box),
      .s1_load_o          (s1_load),
      .s1_req_o           (s1_req),
      .s1_fwd_o           (s1_fwd),
      .s1_fwd_mode_o      (s1_fwd_mode),
      .fpu_inflight_i     (fpu_inflight),
      .fpu_int_ret_i      (wb_int_valid),
      .fpu_strm_ret_i     (wb_strm_valid),
      .int_rd_push_o      (int_rd_push),
      .int_rd_o           (int_rd_new),
      .ssr_en_i           (ssr_en),
      .strm_rd_valid_i    (strm_rd_valid_i),
      .strm_rd_data_i     (strm_rd_data_i),
      .strm_rd_err_i      (strm_rd_err_i),
      .strm_rd_pop_o      (strm_rd_pop_o),
      .strm_wr_ready_i    (strm_wr_ready_i),
      .strm_wr_reserve_o  (strm_wr_reserve_o),
      .streams_drained_i  (drained_q),
      .lsu_ready_i        (lsu_ready),
      .lsu_valid_o        (lsu_valid),
      .lsu_store_o        (lsu_store),
      .lsu_double_o       (lsu_double),
      .lsu_addr_o         (lsu_addr),
      .lsu_wdata_o        (lsu_wdata),
      .lsu_rd_o           (lsu_rd),
      .lsu_box_o          (lsu_box),
      .sync_pop_i         (sync_pop),
      .sync_push_o        (issue_sync_push),
      .sync_push_rsp_o    (issue_sync_rsp),
      .int_inflight_o     (int_inflight),
      .sync_used_o        (sync_used),
      .frm_i              (frm),
      .csr_issue_o        (csr_issue),
      .csr_addr_o         (csr_addr),
      .csr_funct3_o       (csr_funct3),
      .csr_wdata_o        (csr_wdata),
      .csr_write_o        (csr_write),
      .csr_rdata_i        (csr_rdata),
      .abort_i            (abort),
      .abort_ext_i        (abort_ext),
      .flush_pending_i    (flush_pending),
      .stream_err_o       (stream_err),
      .mem_discard_o      (s0_mem_discard),
      .s0_valid_o         (s0_valid),
      .perf_stream_stall_o(perf_stream_stall_o),
      .trace_issue_o      (trace_fp_issue_o)
  );

  // -------------------------------------------------------------------------------------
  // Debug port: the core is halted and this subsystem idle, so S0 reads nothing and no
  // FP load writes port B; the debug access takes read port 0, write port B, and the CSR
  // block's access port.
  // -------------------------------------------------------------------------------------
  assign dbg_fpr_rd = dbg_fp_req_i.valid && !dbg_fp_req_i.csr;
  assign dbg_fpr_we = dbg_fpr_rd && dbg_fp_req_i.write;
  assign dbg_csr = dbg_fp_req_i.valid && dbg_fp_req_i.csr;

  always_comb begin : proc_dbg_mux
    rf_raddr_mux = rf_raddr;
    if (dbg_fpr_rd) begin
      rf_raddr_mux[0] = dbg_fp_req_i.addr[4:0];
    end
    rf_we_b = wb_b_we || dbg_fpr_we;
    rf_waddr_b = dbg_fpr_we ? dbg_fp_req_i.addr[4:0] : wb_b_rd;
    rf_wdata_b = dbg_fpr_we ? dbg_fp_req_i.wdata[Flen-1:0] : wb_b_data;
    csr_issue_mux = csr_issue || dbg_csr;
    csr_addr_mux = dbg_csr ? dbg_fp_req_i.addr : csr_addr;
    csr_funct3_mux = dbg_csr ? 2'b01 : csr_funct3;
    csr_wdata_mux = dbg_csr ? dbg_fp_req_i.wdata[31:0] : csr_wdata;
    csr_write_mux = dbg_csr ? dbg_fp_req_i.write : csr_write;
  end

  always_ff @(posedge clk_i) begin : proc_dbg_rdata
    if (dbg_fpr_rd) begin
      dbg_rdata_q <= 64'(rf_rdata[0]);
    end else if (dbg_csr) begin
      dbg_rdata_q <= {32'd0, csr_rdata};
    end
  end

  assign dbg_fp_rdata_o = dbg_rdata_q;

  nj_fpss_regfile #(
      .Flen(Flen)
  ) u_regfile (
      .clk_i    (clk_i),
      .raddr_i  (rf_raddr_mux),
      .rdata_o  (rf_rdata),
      .we_a_i   (wb_a_we),
      .waddr_a_i(wb_a_rd),
      .wdata_a_i(wb_a_data),
      .we_b_i   (rf_we_b),
      .waddr_b_i(rf_waddr_b),
      .wdata_b_i(rf_wdata_b)
  );

  nj_fpss_hazard u_hazard (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .set_i     (pend_set),
      .set_rd_i  (pend_set_rd),
      .set_skip_i(pend_skip),
      .clr_a_i   (wb_a_we),
      .clr_a_rd_i(wb_a_rd),
      .clr_b_i   (wb_b_we || lsu_pend_clr),
      .clr_b_rd_i(wb_b_rd),
      .pending_o (pending),
      .clr_a_eff_o(wb_a_eff),
      .clr_a_skip_o(wb_a_skip)
  );

  // The FPU result, if valid, is an effective port-A write (wb_a_eff = valid && wb_a_fp).
  assign wb_a_fp = (fpu_out_rsp.tag[6:5] == DestFp) && !wb_a_skip;

  // -------------------------------------------------------------------------------------
  // FPU request register and FPU.
  // -------------------------------------------------------------------------------------
  nj_fpss_fpu_req u_fpu_req (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .load_i         (s1_load),
      .req_i          (s1_req),
      .fwd_i          (s1_fwd),
      .fwd_mode_i     (s1_fwd_mode),
      .free_o         (s1_free),
      .fpu_in_valid_o (fpu_in_valid),
      .fpu_in_ready_i (fpu_in_ready),
      .fpu_in_req_o   (fpu_in_req),
      .fpu_in_fwd_o   (fpu_in_fwd),
      .fpu_in_fwd_mode_o(fpu_in_fwd_mode),
      .fpu_out_valid_i(fpu_out_valid),
      .fpu_out_result_i(fpu_out_rsp.result),
      .acc_valid_o    (acc_valid),
      .acc_rd_o       (acc_rd),
      .acc_box_o      (acc_box),
      .valid_o        (s1_valid),
      .accept_o       (s1_accept),
      .inflight_o     (fpu_inflight),
      .clk_en_o       (fpu_clk_en_o)
  );

  nj_fpu #(
      .Cfg(Cfg)
  ) u_fpu (
      .clk_i      (clk_fpu_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fpu_in_valid),
      .in_ready_o (fpu_in_ready),
      .in_req_i   (fpu_in_req),
      .in_fwd_i   (fpu_in_fwd),
      .in_fwd_mode_i(fpu_in_fwd_mode),
      .out_valid_o(fpu_out_valid),
      .out_ready_i(1'b1),
      .out_rsp_o  (fpu_out_rsp),
      .out_strm_push_o(fpu_out_strm_push),
      .busy_o     (fpu_busy)
  );

  // fpu_clk_en_o (from u_fpu_req's register): the FPU clock runs while S1 holds an
  // operation or the FPU holds accepted ones (busy_o).

  // -------------------------------------------------------------------------------------
  // FP LSU and write-back.
  // -------------------------------------------------------------------------------------
  nj_fpss_lsu #(
      .Flen(Flen)
  ) u_lsu (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hart_idx_i      (hart_idx_i),
      .valid_i         (lsu_valid),
      .ready_o         (lsu_ready),
      .store_i         (lsu_store),
      .double_i        (lsu_double),
      .addr_i          (lsu_addr),
      .wdata_i         (lsu_wdata),
      .rd_i            (lsu_rd),
      .box_i           (lsu_box),
      .tcdm_req_valid_o(tcdm_req_valid_o),
      .tcdm_req_o      (tcdm_req_o),
      .tcdm_gnt_i      (tcdm_gnt_i),
      .tcdm_rsp_i      (tcdm_rsp_i),
      .wb_we_o         (wb_b_we),
      .wb_rd_o         (wb_b_rd),
      .wb_data_o       (wb_b_data),
      .pend_clr_o      (lsu_pend_clr),
      .caq_pop_o       (caq_pop_o),
      .ld_err_o        (lsu_ld_err),
      .st_err_o        (lsu_st_err),
      .idle_o          (lsu_idle)
  );

  nj_fpss_wb #(
      .Flen      (Flen),
      .NumStreams(NumStreams)
  ) u_wb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fpu_out_valid_i (fpu_out_valid),
      .fpu_out_rsp_i   (fpu_out_rsp),
      .fpu_out_strm_push_i(fpu_out_strm_push),
      .int_rd_i        (int_rd_head),
      .wb_a_we_o       (wb_a_we),
      .wb_a_rd_o       (wb_a_rd),
      .wb_a_data_o     (wb_a_data),
      .wb_b_we_i       (wb_b_we),
      .wb_b_rd_i       (wb_b_rd),
      .wb_b_data_i     (wb_b_data),
      .strm_wr_push_o  (strm_wr_push_o),
      .strm_wr_data_o  (strm_wr_data_o),
      .int_valid_o     (wb_int_valid),
      .strm_valid_o    (wb_strm_valid),
      .int_rsp_o       (wb_int_rsp),
      .flags_valid_o   (flags_valid),
      .flags_o         (flags),
      .trace_wb_o      (trace_fp_wb_o),
      .trace_overflow_o(trace_overflow)
  );

  // Integer destinations in flight, the merge with S0's local results and the sync
  // buffer to the core.
  nj_fpss_sync u_sync (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .int_rd_push_i (int_rd_push),
      .int_rd_i      (int_rd_new),
      .int_rd_head_o (int_rd_head),
      .wb_int_valid_i(wb_int_valid),
      .wb_int_rsp_i  (wb_int_rsp),
      .issue_push_i  (issue_sync_push),
      .issue_rsp_i   (issue_sync_rsp),
      .sync_valid_o  (sync_valid_o),
      .sync_rsp_o    (sync_rsp_o),
      .sync_ready_i  (sync_ready_i)
  );

  assign sync_pop = sync_valid_o && sync_ready_i;

  // -------------------------------------------------------------------------------------
  // CSRs and abort.
  // -------------------------------------------------------------------------------------
  nj_fpss_csr u_csr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .csr_issue_i    (csr_issue_mux),
      .csr_addr_i     (csr_addr_mux),
      .csr_funct3_i   (csr_funct3_mux),
      .csr_wdata_i    (csr_wdata_mux),
      .csr_write_i    (csr_write_mux),
      .csr_rdata_o    (csr_rdata),
      .flags_valid_i  (flags_valid),
      .flags_i        (flags),
      .frm_o          (frm),
      .ssr_en_o       (ssr_en),
      .stream_err_i   (stream_err),
      .ld_err_i       (lsu_ld_err),
      .st_err_i       (lsu_st_err),
      .strm_wr_err_i  (|strm_wr_err_i),
      .dbg_abort_i    (dbg_abort_i),
      .fpu_empty_i    (fpu_inflight == '0),
      .abort_o        (abort),
      .abort_ext_o    (abort_ext),
      .flush_o        (strm_flush_o),
      .flush_pending_o(flush_pending),
      .bus_err_o      (bus_err_o),
      .stream_clk_en_o(stream_clk_en_o)
  );

  // -------------------------------------------------------------------------------------
  // FP loads and stores discarded by an abort never reach the LSU, so they never pop the
  // core's consistency address queue. They are counted here (queue entries dropped in
  // discard mode, and an S0 instruction discarded before it issued) and added to
  // caq_discard_cnt_o, a wrapping count, only while the LSU is idle: every access in the LSU
  // at an abort is older than the discarded ones and pops its own entry first, so the
  // queue, which retires entries in offload order by count, never frees the entry of an
  // access still in flight.
  // -------------------------------------------------------------------------------------
  assign seq_mem_discard = q_pop && seq_discard &&
                           ((q_data.instr[6:0] == OpcLoadFp) || (q_data.instr[6:0] == OpcStoreFp));

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_mem_discard_regs
    if (!rst_ni) begin
      mem_disc_pend_q <= '0;
      mem_disc_cnt_q <= '0;
    end else begin
      if (lsu_idle) begin
        mem_disc_cnt_q <= mem_disc_cnt_q + mem_disc_pend_q;
        mem_disc_pend_q <= CaqCntWidth'(seq_mem_discard) + CaqCntWidth'(s0_mem_discard);
      end else begin
        mem_disc_pend_q <= mem_disc_pend_q + CaqCntWidth'(seq_mem_discard) +
                           CaqCntWidth'(s0_mem_discard);
      end
    end
  end

  assign caq_discard_cnt_o = mem_disc_cnt_q;

  // -------------------------------------------------------------------------------------
  // Status and performance (registered).
  // -------------------------------------------------------------------------------------
  assign idle_d = !offload_valid_i && !q_valid && seq_idle && !s0_valid && !s1_valid &&
                  (fpu_inflight == '0) && (int_inflight == '0) && lsu_idle &&
                  (sync_used == '0) && !flush_pending && !fpu_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_status_regs
    if (!rst_ni) begin
      idle_q <= 1'b1;
      drained_q <= 1'b1;
      perf_fpu_busy_q <= 1'b0;
      frep_active_q <= 1'b0;
    end else begin
      idle_q <= idle_d;
      frep_active_q <= !seq_idle;
      drained_q <= &strm_drained_i;
      perf_fpu_busy_q <= s1_accept;
    end
  end

  assign fpss_idle_o = idle_q;
  assign frep_active_o = frep_active_q;
  assign streams_drained_o = drained_q;
  assign perf_fpu_busy_o = perf_fpu_busy_q;

endmodule
