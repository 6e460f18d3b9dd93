// nj_power_tb_cc: one core complex (nj_core_complex, hart 0, of the bench's configuration
// Cfg) for power_gate_enables, with the core bench's TCDM models on the data and stream
// ports (nj_core_tb_tcdm, grant probability 100 - bp_pct_i percent) and its 32-bit port
// models on the peripheral and external ports (nj_core_tb_mem32, ready 100 - bp_pct_i
// percent, latency up to lat_max_i), and an instruction line model on the L1 port: a
// request is accepted in a cycle whose ready register was drawn high (probability
// 100 - bp_pct_i percent) and answered, in request order, 3 to 3 + lat_max_i cycles later
// with the line of gate_enables.hex (assembled by gen.py at 0x80000000 for Cfg). The bench
// drives run and msip; the program's markers (stores to 0x100807F0) are reported on
// marker_o. *_edges_o count the rising edges of the core, FPU and stream clocks behind the
// three clock gates (hierarchical references to the gated clocks) since time zero. The
// bench's reference values: fp_bits (IEEE 754 encoding of a small integer at Cfg.Flen),
// the FP operands and stream elements it places with load_data, and the results it
// expects (exp_fp_result, exp_stream_sum). Every random source draws from a generator of
// its own (nj_tb_rand_pkg).
`timescale 1ns / 1ps
module nj_power_tb_cc #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  int unsigned                    bp_pct_i,
    input  int unsigned                    lat_max_i,
    input  logic                           run_i,
    input  logic                           msip_i,
    output nj_pkg::nj_hart_status_t        hart_status_o,
    output int unsigned                    marker_o,
    output longint unsigned                marker_cnt_o,
    output longint unsigned                core_edges_o,
    output longint unsigned                fpu_edges_o,
    output longint unsigned                stream_edges_o,
    output logic                           proto_err_o
);
  import nj_pkg::*;

  localparam int unsigned S = Cfg.NumStreams;
  // The program's layout (cases/gate_enables.S): FP operands a and b at TCDM byte offsets 0
  // and 8, (a + b)^2 at 16 (data port); stream s's eight elements from 0x100 + 0x100 s
  // (stream s's port), their sum at 0x20 + 8 s (data port).
  localparam int unsigned FpA = 3;
  localparam int unsigned FpB = 5;
  localparam int unsigned StreamElems = 8;
  localparam int unsigned ElemBytes = Cfg.Flen / 8;
  localparam logic [31:0] CodeBase = 32'h8000_0000;
  localparam int unsigned CodeWords = 1024;

  nj_hart_ctrl_t                hart_ctrl;
  nj_hart_status_t              hart_status;
  nj_perf_event_t               perf;
  logic                         mtie;
  nj_dbg_rsp_t                  dbg_rsp;
  logic                         l1_req_valid;
  nj_l1_req_t                   l1_req;
  nj_l1_rsp_t                   l1_rsp;
  logic                         l1_flush_req;
  logic                         l1_flush_ack;
  logic            [S:0]        tcdm_req_valid;
  nj_tcdm_req_t    [S:0]        tcdm_req;
  logic            [S:0]        tcdm_gnt;
  nj_tcdm_rsp_t    [S:0]        tcdm_rsp;
  logic            [S:0]        tcdm_perr;
  logic                         periph_req_valid;
  nj_mem32_req_t                periph_req;
  logic                         periph_req_ready;
  nj_mem32_rsp_t                periph_rsp;
  logic                         ext_req_valid;
  nj_mem32_req_t                ext_req;
  logic                         ext_req_ready;
  nj_mem32_rsp_t                ext_rsp;
  logic                         p_wr_valid;
  logic            [31:0]       p_wr_addr;
  logic            [31:0]       p_wr_data;
  logic                         p_perr;
  logic                         e_wr_valid;
  logic            [31:0]       e_wr_addr;
  logic            [31:0]       e_wr_data;
  logic                         e_perr;
  nj_trace_int_t                trace_int;
  nj_trace_int_wb_t             trace_int_wb;
  nj_trace_fp_issue_t           trace_fp_issue;
  nj_trace_fp_wb_t              trace_fp_wb;
  longint unsigned              mtime;

  always_comb begin
    hart_ctrl           = '0;
    hart_ctrl.run       = run_i;
    hart_ctrl.boot_addr = CodeBase;
    hart_ctrl.msip      = msip_i;
  end

  nj_core_complex #(
      .Cfg    (Cfg),
      .HartIdx(0)
  ) u_cc (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .test_en_i         (1'b0),
      .hart_id_i         (32'h0),
      .hart_ctrl_i       (hart_ctrl),
      .hart_status_o     (hart_status),
      .perf_o            (perf),
      .mtime_i           (64'(mtime)),
      .mtie_o            (mtie),
      .dbg_req_i         ('0),
      .dbg_rsp_o         (dbg_rsp),
      .l1_req_valid_o    (l1_req_valid),
      .l1_req_o          (l1_req),
      .l1_req_ready_i    (l1_ready_q),
      .l1_rsp_i          (l1_rsp),
      .l1_flush_req_o    (l1_flush_req),
      .l1_flush_ack_i    (l1_flush_ack),
      .tcdm_req_valid_o  (tcdm_req_valid),
      .tcdm_req_o        (tcdm_req),
      .tcdm_gnt_i        (tcdm_gnt),
      .tcdm_rsp_i        (tcdm_rsp),
      .periph_req_valid_o(periph_req_valid),
      .periph_req_o      (periph_req),
      .periph_req_ready_i(periph_req_ready),
      .periph_rsp_i      (periph_rsp),
      .ext_req_valid_o   (ext_req_valid),
      .ext_req_o         (ext_req),
      .ext_req_ready_i   (ext_req_ready),
      .ext_rsp_i         (ext_rsp),
      .trace_int_o       (trace_int),
      .trace_int_wb_o    (trace_int_wb),
      .trace_fp_issue_o  (trace_fp_issue),
      .trace_fp_wb_o     (trace_fp_wb)
  );

  // Instruction lines.
  logic [31:0] code[CodeWords];
  typedef struct {
    nj_line_addr_t   addr;
    longint unsigned due;
  } line_req_t;
  line_req_t l1_pend[$];
  longint unsigned cyc;
  longint unsigned l1_last_due;
  logic l1_ready_q;
  nj_tb_rand_pkg::nj_tb_rand rng_l1_ready;
  nj_tb_rand_pkg::nj_tb_rand rng_l1_lat;

  initial begin
    rng_l1_ready = new($sformatf("%m.l1_ready"));
    rng_l1_lat   = new($sformatf("%m.l1_latency"));
  end

  initial begin
    for (int i = 0; i < CodeWords; i++) code[i] = 32'h0000_0013;
    $readmemh("gate_enables.hex", code);
  end

  // A request is taken in a cycle with the ready register high; responses in request order.
  always @(posedge clk_i or negedge rst_ni) begin : proc_l1
    if (!rst_ni) begin
      l1_pend.delete();
      l1_rsp <= '0;
      l1_flush_ack <= 1'b0;
      l1_ready_q <= 1'b0;
      cyc = 0;
      l1_last_due = 0;
      mtime <= 0;
    end else begin
      cyc++;
      mtime <= mtime + 1;
      if (l1_req_valid && l1_ready_q) begin
        automatic longint unsigned due = cyc + 3 + rng_l1_lat.urange(lat_max_i);
        if (due <= l1_last_due) due = l1_last_due + 1;
        l1_last_due = due;
        l1_pend.push_back('{l1_req.addr, due});
      end
      l1_ready_q <= rng_l1_ready.chance(100 - bp_pct_i);
      l1_rsp <= '0;
      if ((l1_pend.size() != 0) && (l1_pend[0].due <= cyc)) begin
        automatic line_req_t r = l1_pend.pop_front();
        automatic logic [31:0] byte_addr = {r.addr, 5'b0};
        automatic logic [LineBits-1:0] line = '0;
        for (int j = 0; j < 8; j++) begin
          automatic longint unsigned w = (longint'(byte_addr - CodeBase) >> 2) + j;
          line[32*j+:32] = (w < CodeWords) ? code[w] : 32'h0000_0013;
        end
        l1_rsp.valid <= 1'b1;
        l1_rsp.addr  <= r.addr;
        l1_rsp.data  <= line;
        l1_rsp.err   <= 1'b0;
      end
      l1_flush_ack <= l1_flush_req && !l1_flush_ack;
    end
  end

  // Element at TCDM byte offset off merged into its word (an FLEN 32 element fills one half).
  function automatic logic [63:0] merge_elem(logic [63:0] w, int unsigned off, logic [63:0] v);
    if (ElemBytes == 8) return v;
    if (off % 8 == 4) return {v[31:0], w[31:0]};
    return {w[63:32], v[31:0]};
  endfunction

  event load_ev;

  // TCDM (port 0 data, 1 + s stream s), peripheral and external ports.
  for (genvar p = 0; p <= S; p++) begin : gen_tcdm
    nj_core_tb_tcdm #(
        .Words(Cfg.TcdmBytes / 8)
    ) u_tcdm (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .gnt_pct_i  (100 - bp_pct_i),
        .req_valid_i(tcdm_req_valid[p]),
        .req_i      (tcdm_req[p]),
        .gnt_o      (tcdm_gnt[p]),
        .rsp_o      (tcdm_rsp[p]),
        .proto_err_o(tcdm_perr[p])
    );
    always @(load_ev) begin : proc_load
      if (p == 0) begin
        u_tcdm.mem[0] = merge_elem(u_tcdm.mem[0], 0, fp_bits(FpA));
        u_tcdm.mem[1] = merge_elem(u_tcdm.mem[1], 8, fp_bits(FpB));
        u_tcdm.mem[2] = '0;
        for (int unsigned s = 0; s < S; s++) u_tcdm.mem[4+s] = '0;
      end else begin
        for (int unsigned k = 0; k < StreamElems; k++) begin
          automatic int unsigned off = 32'h100 * p + ElemBytes * k;
          u_tcdm.mem[off/8] = merge_elem(u_tcdm.mem[off/8], off, fp_bits(stream_elem(p - 1, k)));
        end
      end
    end
  end

  nj_core_tb_mem32 #(
      .MaxOutstanding(1)
  ) u_periph (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ready_pct_i(100 - bp_pct_i),
      .max_lat_i  (lat_max_i),
      .req_valid_i(periph_req_valid),
      .req_i      (periph_req),
      .req_ready_o(periph_req_ready),
      .rsp_o      (periph_rsp),
      .wr_valid_o (p_wr_valid),
      .wr_addr_o  (p_wr_addr),
      .wr_data_o  (p_wr_data),
      .proto_err_o(p_perr)
  );

  nj_core_tb_mem32 #(
      .MaxOutstanding(8)
  ) u_ext (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ready_pct_i(100 - bp_pct_i),
      .max_lat_i  (lat_max_i),
      .req_valid_i(ext_req_valid),
      .req_i      (ext_req),
      .req_ready_o(ext_req_ready),
      .rsp_o      (ext_rsp),
      .wr_valid_o (e_wr_valid),
      .wr_addr_o  (e_wr_addr),
      .wr_data_o  (e_wr_data),
      .proto_err_o(e_perr)
  );

  always @(posedge clk_i or negedge rst_ni) begin : proc_marker
    if (!rst_ni) begin
      marker_o <= 0;
      marker_cnt_o <= 0;
    end else if (p_wr_valid && (p_wr_addr == 32'h1008_07f0)) begin
      marker_o <= p_wr_data;
      marker_cnt_o <= marker_cnt_o + 1;
    end
  end

  assign proto_err_o = (|tcdm_perr) || p_perr || e_perr;
  assign hart_status_o = hart_status;

  // Edges of the gated clocks (counted from time zero; the bench takes differences).
  initial begin
    core_edges_o = 0;
    fpu_edges_o = 0;
    stream_edges_o = 0;
  end
  always @(posedge u_cc.clk_core) core_edges_o <= core_edges_o + 1;
  always @(posedge u_cc.clk_fpu) fpu_edges_o <= fpu_edges_o + 1;
  always @(posedge u_cc.clk_stream) stream_edges_o <= stream_edges_o + 1;

  // IEEE 754 encoding at Cfg.Flen (binary64 or binary32) of the integer n, 0 < n < 2^24.
  function automatic logic [63:0] fp_bits(int unsigned n);
    int unsigned e = 0;
    logic [63:0] frac;
    while ((n >> (e + 1)) != 0) e++;
    frac = 64'(n) - (64'd1 << e);
    if (Cfg.Flen == 64) return (64'(1023 + e) << 52) | (frac << (52 - e));
    return 64'((32'(127 + e) << 23) | 32'(frac << (23 - e)));
  endfunction

  // Element k of stream s: 8 s + k + 1.
  function automatic int unsigned stream_elem(int unsigned s, int unsigned k);
    return StreamElems * s + k + 1;
  endfunction

  function automatic logic [63:0] exp_fp_result();
    return fp_bits((FpA + FpB) * (FpA + FpB));
  endfunction

  function automatic logic [63:0] exp_stream_sum(int unsigned s);
    int unsigned sum = 0;
    for (int unsigned k = 0; k < StreamElems; k++) sum += stream_elem(s, k);
    return fp_bits(sum);
  endfunction

  // The FP operands, every stream's elements, and the result words cleared (so a result of
  // a run cut short by a reset cannot pass for one of the next run): each port model loads
  // its own part on load_ev (gen_tcdm).
  task automatic load_data();
    ->load_ev;
    #0;
  endtask

  // The result word at TCDM byte offset off of the data port (FLEN 32: its lower half, the
  // upper half must be 0).
  function automatic logic [63:0] data_word(int unsigned off);
    return gen_tcdm[0].u_tcdm.mem[off/8];
  endfunction

endmodule
