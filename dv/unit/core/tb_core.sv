// tb_core: unit bench of nj_core alone (edge_main, or the configuration NJ_CFG_SEL selects).
//
// Models: same-cycle instruction memory with random misses and an error region, a TCDM
// data port with random grant delay and responses two cycles after the grant, peripheral
// and external 32-bit ports with random ready and latency and error regions, an offload
// and sync model that returns credits, a stream configuration model, and interrupt levels
// driven by the bench. The core clock is gated as the core complex gates it:
// nj_tech_clk_gate with enable run && !(sleep_o && (irq_i & irq_enable_o) == 0).
// A program (gen.py output <prog>.hex) ends by storing to tohost on the external path:
// 1 is a pass, any other value the program's failure code. With +exp= the commit trace is
// compared with Spike's commit list (nj_core_tb_trace_sb). Bench control registers in the
// peripheral window (BenchBase) let a program raise and clear interrupt levels, also
// relative to the cycle in which sleep_o rises. Figures: nj_core_tb_perf and the wake
// latency (interrupt level rising to the first instruction after a clock-gated WFI
// entering execute), which fails the test above WakeTarget cycles when the fetch model
// injects no misses (the target assumes the handler is fetched from the L0).
// Plusargs: +prog= +exp= +sym= +imiss= +gnt= +pready= +plat= +eready= +elat= +timeout=
// +perf (no random stalls) +ungated (clock gate forced open, for comparison) +reset_at=
// (reset under traffic, then the program runs again) +trace (print the commit trace)
// +olat= (longest credit return of the offload model) +fp_hold (the offload model holds
// its credits behind a long frep or a stuck instruction until the debug abort). With NJ_TB_PORTS_ONLY the bench
// reads nothing inside nj_core (the debug-entry priority sequence, which samples the
// execute stage, is left out), so the core may be a netlist.
`timescale 1ns / 1ps
`ifndef NJ_CFG_SEL
`define NJ_CFG_SEL 0
`endif
module tb_core;
  import nj_pkg::*;

  localparam nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::cfg_select(`NJ_CFG_SEL);
  localparam logic [31:0] TcdmBase = Cfg.ClusterBase;
  localparam logic [31:0] PeriphBase = Cfg.ClusterBase + 32'h8_0000;
  localparam logic [31:0] BenchBase = Cfg.ClusterBase + 32'h8_1F00;
  localparam logic [31:0] BootAddr = 32'h8000_0000;
  localparam logic [31:0] ToHost = 32'h8007_F000;
  localparam int unsigned WakeTarget = 10;

  // Bench control register offsets from BenchBase.
  localparam logic [7:0] RegIrqSet = 8'h00;  // raise levels after RegIrqDelay cycles
  localparam logic [7:0] RegIrqClr = 8'h04;  // clear levels now
  localparam logic [7:0] RegIrqDelay = 8'h08;
  localparam logic [7:0] RegIrqArm = 8'h0C;  // raise these levels when sleep_o rises ...
  localparam logic [7:0] RegIrqArmOfs = 8'h10;  // ... this many cycles later
  localparam logic [7:0] RegFpIdleIrq = 8'h14;  // non-zero: irq_i[16] follows fpss_idle

  logic clk;
  logic rst_n;
  logic clk_core;
  logic cg_en;
  longint unsigned cyc;

  nj_hart_ctrl_t hart_ctrl;
  nj_irq_t irq;
  nj_irq_t irq_enable;
  logic sleep;
  nj_hart_status_t status;
  nj_fetch_req_t fetch_req;
  nj_fetch_rsp_t fetch_rsp;
  logic fetch_flush;
  logic fetch_flush_done;
  logic tcdm_req_valid;
  nj_tcdm_req_t tcdm_req;
  logic tcdm_gnt;
  nj_tcdm_rsp_t tcdm_rsp;
  logic periph_req_valid;
  nj_mem32_req_t periph_req;
  logic periph_req_ready;
  nj_mem32_rsp_t periph_rsp;
  logic ext_req_valid;
  nj_mem32_req_t ext_req;
  logic ext_req_ready;
  nj_mem32_rsp_t ext_rsp;
  logic offload_valid;
  nj_offload_req_t offload_req;
  logic offload_credit;
  logic sync_valid;
  nj_sync_rsp_t sync_rsp;
  logic sync_ready;
  logic fpss_idle;
  logic caq_pop;
  // Credits and CAQ retirements reach the gated core as wrapping counts kept in the ungated
  // domain, as in nj_core_complex.
  logic [$clog2(Cfg.OffloadDepth):0] credit_cnt;
  logic [CaqCntWidth-1:0] caq_retire_cnt;
  logic scfg_valid;
  nj_scfg_req_t scfg_req;
  logic scfg_ready;
  nj_scfg_rsp_t scfg_rsp;
  nj_perf_event_t perf;
  nj_trace_int_t trace_int;
  nj_trace_int_wb_t trace_int_wb;
  // Debug port (driven by the debug sequence of nj_core_tb_ctrl.svh) and mtime (the
  // cycle count divided by 4, as a slow timer).
  logic [63:0] mtime;
  nj_dbg_req_t dbg_req;
  nj_dbg_rsp_t dbg_rsp;
  nj_fp_dbg_req_t fp_dbg_req;
  logic fpss_dbg_abort;
  logic frep_active;
  int unsigned fp_aborts;

  logic p_wr_valid, e_wr_valid;
  logic [31:0] p_wr_addr, p_wr_data, e_wr_addr, e_wr_data;
  logic tcdm_perr, p_perr, e_perr, o_perr;
  int unsigned num_offloads;
  logic sb_done;
  int unsigned sb_matched, sb_errors;

  int unsigned imiss_pct, gnt_pct, pready_pct, plat, eready_pct, elat;
  longint unsigned timeout;
  bit ungated;

  // ---------------------------------------------------------------------------------------
  // Clock, reset, clock gate
  // ---------------------------------------------------------------------------------------
  initial clk = 1'b0;
  always #1 clk = !clk;

  always @(posedge clk) cyc <= cyc + 1;
  initial cyc = 0;

  // rst_clk_en opens the gate only around a reset under traffic: Verilator evaluates
  // `disable iff` of the bound assertions at clock edges only, so the clock must run
  // while reset is applied for attempts that straddle the reset to be disabled.
  logic rst_clk_en;
  assign cg_en = ungated || rst_clk_en || dbg_req.haltreq || dbg_rsp.halted ||
      ((hart_ctrl.run || !status.parked) && !(sleep && ((irq & irq_enable) == '0)));
  assign mtime = {2'b00, cyc[63:2]};

  nj_tech_clk_gate u_cg (
      .clk_i    (clk),
      .en_i     (cg_en),
      .test_en_i(1'b0),
      .clk_o    (clk_core)
  );

  // ---------------------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------------------
  nj_core #(
      .Cfg(Cfg)
  ) u_core (
      .clk_i             (clk_core),
      .rst_ni            (rst_n),
      .hart_id_i         (32'd0),
      .hart_ctrl_i       (hart_ctrl),
      .irq_i             (irq),
      .irq_enable_o      (irq_enable),
      .mtime_i           (mtime),
      .dbg_req_i         (dbg_req),
      .dbg_rsp_o         (dbg_rsp),
      .fp_dbg_req_o      (fp_dbg_req),
      .fp_dbg_rdata_i    (64'd0),
      .frep_active_i     (frep_active),
      .fpss_dbg_abort_o  (fpss_dbg_abort),
      .sleep_o           (sleep),
      .status_o          (status),
      .fetch_req_o       (fetch_req),
      .fetch_rsp_i       (fetch_rsp),
      .fetch_flush_o     (fetch_flush),
      .fetch_flush_done_i(fetch_flush_done),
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
      .offload_valid_o   (offload_valid),
      .offload_req_o     (offload_req),
      .offload_credit_cnt_i(credit_cnt),
      .sync_valid_i      (sync_valid),
      .sync_rsp_i        (sync_rsp),
      .sync_ready_o      (sync_ready),
      .fpss_idle_i       (fpss_idle),
      .streams_drained_i (1'b1),
      .caq_retire_cnt_i  (caq_retire_cnt),
      .scfg_valid_o      (scfg_valid),
      .scfg_req_o        (scfg_req),
      .scfg_ready_i      (scfg_ready),
      .scfg_rsp_i        (scfg_rsp),
      .perf_o            (perf),
      .trace_int_o       (trace_int),
      .trace_int_wb_o    (trace_int_wb)
  );

  // ---------------------------------------------------------------------------------------
  // Models (all on the ungated clock, as the L0, TCDM and ports of the core complex)
  // ---------------------------------------------------------------------------------------
  nj_core_tb_imem u_imem (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .miss_pct_i  (imiss_pct),
      .fetch_req_i (fetch_req),
      .fetch_rsp_o (fetch_rsp),
      .flush_i     (fetch_flush),
      .flush_done_o(fetch_flush_done)
  );

  // Error words: the top 1 KiB of the TCDM (TCDM_ERR of the programs).
  nj_core_tb_tcdm #(
      .Words(Cfg.TcdmBytes / 8),
      .ErrLo(16'(Cfg.TcdmBytes / 8 - 128)),
      .ErrHi(16'(Cfg.TcdmBytes / 8))
  ) u_tcdm (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .gnt_pct_i  (gnt_pct),
      .req_valid_i(tcdm_req_valid),
      .req_i      (tcdm_req),
      .gnt_o      (tcdm_gnt),
      .rsp_o      (tcdm_rsp),
      .proto_err_o(tcdm_perr)
  );

  nj_core_tb_mem32 #(
      .ErrLo         (PeriphBase + 32'h1E00),
      .ErrHi         (PeriphBase + 32'h1F00),
      .MaxOutstanding(1)
  ) u_periph (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .ready_pct_i(pready_pct),
      .max_lat_i  (plat),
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
      .ErrLo         (32'hE000_0000),
      .ErrHi         (32'hF000_0000),
      .MaxOutstanding(8)
  ) u_ext (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .ready_pct_i(eready_pct),
      .max_lat_i  (elat),
      .req_valid_i(ext_req_valid),
      .req_i      (ext_req),
      .req_ready_o(ext_req_ready),
      .rsp_o      (ext_rsp),
      .wr_valid_o (e_wr_valid),
      .wr_addr_o  (e_wr_addr),
      .wr_data_o  (e_wr_data),
      .proto_err_o(e_perr)
  );

  always_ff @(posedge clk or negedge rst_n) begin : proc_count_regs
    if (!rst_n) begin
      credit_cnt <= '0;
      caq_retire_cnt <= '0;
    end else begin
      credit_cnt <= credit_cnt + ($clog2(Cfg.OffloadDepth) + 1)'(offload_credit);
      caq_retire_cnt <= caq_retire_cnt + CaqCntWidth'(caq_pop);
    end
  end

  nj_core_tb_offload #(
      .OffloadDepth(Cfg.OffloadDepth)
  ) u_offload (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .offload_valid_i(offload_valid && u_cg.en_latched),
      .offload_req_i  (offload_req),
      .credit_o       (offload_credit),
      .sync_valid_o   (sync_valid),
      .sync_rsp_o     (sync_rsp),
      .sync_ready_i   (sync_ready),
      .fpss_idle_o    (fpss_idle),
      .caq_pop_o      (caq_pop),
      .num_offloads_o (num_offloads),
      .abort_i        (fpss_dbg_abort),
      .frep_active_o  (frep_active),
      .aborts_o       (fp_aborts),
      .proto_err_o    (o_perr)
  );

  nj_core_tb_scfg u_scfg (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(scfg_valid),
      .req_i  (scfg_req),
      .ready_o(scfg_ready),
      .rsp_o  (scfg_rsp)
  );

  nj_core_tb_trace_sb u_sb (
      .clk_i     (clk_core),
      .rst_ni    (rst_n),
      .trace_i   (trace_int),
      .trace_wb_i(trace_int_wb),
      .done_o    (sb_done),
      .matched_o (sb_matched),
      .errors_o  (sb_errors)
  );

  nj_core_tb_perf u_perf (
      .clk_i  (clk_core),
      .rst_ni (rst_n),
      .cyc_i  (cyc),
      .trace_i(trace_int)
  );

  `include "nj_core_tb_ctrl.svh"
  `include "nj_core_tb_dbg.svh"
  `include "nj_core_tb_dbg_frep.svh"
`ifndef NJ_TB_PORTS_ONLY
  `include "nj_core_tb_dbg_prio.svh"
`endif

endmodule
