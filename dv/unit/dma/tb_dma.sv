// tb_dma: unit bench of nj_dma, written from the DMA chapter.
//
// Drives the host port (narrow AXI4 subordinate, one access at a time) and every hart's
// peripheral port from bench tasks, serves the TCDM lanes with nj_dma_tb_tcdm (random
// grants per lane, fixed latency) and the SoC-side AXI4 manager with the project's memory
// agent (nj_axi_mem_agent: random backpressure and latency, error ranges, protocol checks,
// fill pattern). Expected values come from the bench's reference model nj_dma_tb_ref:
// launch results (IDs in order without gaps, error IDs with the refusal cause, nothing
// accessed), the cause of every transfer, both memories after every batch, DONE_ID,
// STATUS, the per-set interrupt state and levels, the event outputs (done and error pulses,
// read and write beats against the AXI beats) and idle_o.
// Inputs change at the falling edge of their clock; handshakes are sampled at the rising
// edge. Tests (+test=): align, cross4k, shapes, queue, idwrap, baddesc, errors, abort,
// reset, contention, perf, overlap, abort_ids, random (one file each).
`ifndef NJ_CFG_SEL
`define NJ_CFG_SEL 0
`endif
module tb_dma;
  timeunit 1ps; timeprecision 1ps;
  import nj_pkg::*;

  localparam nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::cfg_select(`NJ_CFG_SEL);
  localparam int unsigned NumHarts = Cfg.NumHarts;
  localparam int unsigned Lanes = Cfg.DmaLanes;
  localparam int unsigned DW = Cfg.DmaDataWidth;
  localparam int unsigned B = DW / 8;
  localparam int unsigned TcdmBytes = Cfg.TcdmBytes;
  localparam logic [31:0] Base = Cfg.ClusterBase;
  localparam logic [31:0] Win = Base + 32'h8_1000;
  localparam int unsigned IW = nj_dma_pkg::DmaIdWidth;
  localparam int unsigned HostSet = 8;
  localparam int unsigned QueueDepth = Cfg.DmaQueueDepth;
  // Register offsets (DMA chapter).
  localparam logic [11:0] RSrc = 12'h000, RDst = 12'h004, RLen = 12'h008, RReps1 = 12'h00c;
  localparam logic [11:0] RSs1 = 12'h010, RDs1 = 12'h014, RReps2 = 12'h018, RSs2 = 12'h01c;
  localparam logic [11:0] RDs2 = 12'h020, RIrqEn = 12'h024, RIrqSt = 12'h028;
  localparam logic [11:0] RIrqClr = 12'h02c, RLaunch = 12'h030, RLastId = 12'h034;
  localparam logic [11:0] RInfo = 12'h400, RWidth = 12'h404, RStatus = 12'h408;
  localparam logic [11:0] RDoneId = 12'h40c, RNextId = 12'h410, RAbort = 12'h414;
  localparam logic [11:0] RXfer = 12'h480;
  // Memory areas: TCDM sources in the lower half, destinations in the upper half; AXI
  // sources (never written, fill pattern) and destinations.
  localparam logic [31:0] TcdmSrc = Base;
  localparam logic [31:0] TcdmDst = Base + TcdmBytes / 2;
  localparam logic [31:0] ExtSrc = 32'h4000_0000;
  localparam logic [31:0] ExtDst = 32'h8000_0000;

  import nj_dma_tb_pkg::*;
  typedef nj_dma_tb_ref#(
      .B(B),
      .TcdmBytes(TcdmBytes),
      .Base(Base)
  ) ref_t;
  typedef ref_t::desc_t desc_t;

  // One launched or refused descriptor of a batch.
  typedef struct {
    desc_t d;
    int unsigned port;  // staging set: hart index, or HostSet
    logic [31:0] ret;  // value of the launch read
    int unsigned want_cause;
    bit abort_ok;  // aborted: done or cause 10 accepted
    bit must_abort;  // aborted while queued: cause 10 required
  } xfer_t;

  // ---------------------------------------------------------------------------------------
  // Clocks, resets
  // ---------------------------------------------------------------------------------------
  logic clk = 1'b0;
  logic soc_clk = 1'b0;
  logic rst_n = 1'b1;  // falls at the first reset_dut (an edge for every flop)
  logic soc_rst_n = 1'b1;
  longint unsigned cyc = 0;
  initial forever #1000 clk = ~clk;
  initial begin
    #(317);
    forever #1250 soc_clk = ~soc_clk;
  end
  always @(posedge clk) cyc++;

  // ---------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------
  nj_axi_req_t axi_req;
  nj_axi_rsp_t axi_rsp;
  logic [NumHarts-1:0] periph_req_valid;
  nj_mem32_req_t [NumHarts-1:0] periph_req;
  logic [NumHarts-1:0] periph_req_ready;
  nj_mem32_rsp_t [NumHarts-1:0] periph_rsp;
  logic [Lanes-1:0] tcdm_req_valid;
  nj_tcdm_req_t [Lanes-1:0] tcdm_req;
  logic [Lanes-1:0] tcdm_gnt;
  nj_tcdm_rsp_t [Lanes-1:0] tcdm_rsp;
  logic launch_stop = 1'b0;
  logic idle;
  logic [7:0] evt_rd_beats;
  logic [7:0] evt_wr_beats;
  logic evt_busy;
  logic evt_done;
  logic evt_err;
  logic [NumHarts-1:0] hart_irq;
  nj_dma_pkg::nj_dma_ax_t soc_aw;
  nj_dma_pkg::nj_dma_ax_t soc_ar;
  nj_dma_pkg::nj_dma_b_t soc_b;

  nj_axi_if #(
      .DW(DW),
      .IW(IW)
  ) u_axi_if (
      .clk  (soc_clk),
      .rst_n(soc_rst_n)
  );

  nj_dma #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i(clk),
      .clk_front_i(clk),
      .clk_cdc_i(clk),
      .clk_tcdm_i(clk),
      .clk_realign_i(clk),
      .clk_evt_i(clk),
      .rst_ni(rst_n),
      .blk_rst_ni(rst_n),
      .soc_clk_i(soc_clk),
      .soc_rst_ni(soc_rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp),
      .periph_req_valid_i(periph_req_valid),
      .periph_req_i(periph_req),
      .periph_req_ready_o(periph_req_ready),
      .periph_rsp_o(periph_rsp),
      .tcdm_req_valid_o(tcdm_req_valid),
      .tcdm_req_o(tcdm_req),
      .tcdm_gnt_i(tcdm_gnt),
      .tcdm_rsp_i(tcdm_rsp),
      .launch_stop_i(launch_stop),
      .idle_o(idle),
      .evt_rd_beats_o(evt_rd_beats),
      .evt_wr_beats_o(evt_wr_beats),
      .evt_busy_o(evt_busy),
      .evt_done_o(evt_done),
      .evt_err_o(evt_err),
      .hart_irq_o(hart_irq),
      .soc_aw_valid_o(u_axi_if.awvalid),
      .soc_aw_ready_i(u_axi_if.awready),
      .soc_aw_o(soc_aw),
      .soc_w_valid_o(u_axi_if.wvalid),
      .soc_w_ready_i(u_axi_if.wready),
      .soc_w_data_o(u_axi_if.wdata),
      .soc_w_strb_o(u_axi_if.wstrb),
      .soc_w_last_o(u_axi_if.wlast),
      .soc_b_valid_i(u_axi_if.bvalid),
      .soc_b_ready_o(u_axi_if.bready),
      .soc_b_i(soc_b),
      .soc_ar_valid_o(u_axi_if.arvalid),
      .soc_ar_ready_i(u_axi_if.arready),
      .soc_ar_o(soc_ar),
      .soc_r_valid_i(u_axi_if.rvalid),
      .soc_r_ready_o(u_axi_if.rready),
      .soc_r_id_i(u_axi_if.rid),
      .soc_r_data_i(u_axi_if.rdata),
      .soc_r_resp_i(nj_axi_resp_e'(u_axi_if.rresp)),
      .soc_r_last_i(u_axi_if.rlast)
  );

  assign u_axi_if.awid = soc_aw.id;
  assign u_axi_if.awaddr = soc_aw.addr;
  assign u_axi_if.awlen = soc_aw.len;
  assign u_axi_if.awsize = soc_aw.size;
  assign u_axi_if.awburst = soc_aw.burst;
  assign u_axi_if.awlock = soc_aw.lock;
  assign u_axi_if.awcache = soc_aw.cache;
  assign u_axi_if.awprot = soc_aw.prot;
  assign u_axi_if.awqos = soc_aw.qos;
  assign u_axi_if.arid = soc_ar.id;
  assign u_axi_if.araddr = soc_ar.addr;
  assign u_axi_if.arlen = soc_ar.len;
  assign u_axi_if.arsize = soc_ar.size;
  assign u_axi_if.arburst = soc_ar.burst;
  assign u_axi_if.arlock = soc_ar.lock;
  assign u_axi_if.arcache = soc_ar.cache;
  assign u_axi_if.arprot = soc_ar.prot;
  assign u_axi_if.arqos = soc_ar.qos;
  assign soc_b.id = u_axi_if.bid;
  assign soc_b.resp = nj_axi_resp_e'(u_axi_if.bresp);

  nj_dma_tb_tcdm #(
      .Lanes(Lanes),
      .Bytes(TcdmBytes)
  ) u_tcdm (
      .clk_i(clk),
      .rst_ni(rst_n),
      .req_valid_i(tcdm_req_valid),
      .req_i(tcdm_req),
      .gnt_o(tcdm_gnt),
      .rsp_o(tcdm_rsp)
  );

  // ---------------------------------------------------------------------------------------
  // Bench state
  xfer_t xs[$];  // the batch being launched
  xfer_t acc[$];  // its accepted transfers in ID order
  // ---------------------------------------------------------------------------------------
  nj_axi_mem_agent #(.DW(DW), .IW(IW)) agent;
  ref_t rm;
  int unsigned errors = 0;
  int unsigned seed;
  string test_name;
  logic [15:0] next_seq = 16'h0;  // the bench's expected NEXT_ID
  longint unsigned done_pulses = 0;
  longint unsigned err_pulses = 0;
  longint unsigned rd_beat_evts = 0;
  longint unsigned wr_beat_evts = 0;
  longint unsigned busy_cycles = 0;
  longint unsigned want_done = 0;
  longint unsigned want_err = 0;
  bit [1:0] set_irq_want[9];  // expected IRQ_STATUS per set
  bit [1:0] set_irq_en[9];
  bit host_busy = 1'b0;  // one host access at a time
  int unsigned host_pending = 0;
  int unsigned hart_pending[NumHarts];
  bit in_reset = 1'b0;
  longint unsigned launches_returned = 0;  // accepted launches whose read returned
  bit watch_inflight = 1'b0;
  bit queue_launching = 1'b0;
  int unsigned ports_running = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR: %s (cycle %0d)", msg, cyc);
  endfunction

  // Event outputs.
  always @(posedge clk) begin
    if (rst_n) begin
      if (evt_done) done_pulses++;
      if (evt_err) err_pulses++;
      rd_beat_evts += evt_rd_beats;
      wr_beat_evts += evt_wr_beats;
      if (evt_busy) busy_cycles++;
      if (evt_rd_beats > 1 || evt_wr_beats > 1) fail("more than one beat event per cycle");
    end
  end

  // In-flight bound: launches returned minus completions never exceed the queue depth.
  always @(posedge clk) begin
    if (watch_inflight && launches_returned > done_pulses + QueueDepth) begin
      fail($sformatf(
           "%0d transfers in flight, queue depth %0d", launches_returned - done_pulses, QueueDepth
           ));
    end
  end

  // Hart port responses only for outstanding requests.
  for (genvar h = 0; h < NumHarts; h++) begin : gen_port_check
    always @(posedge clk) begin
      if (rst_n && periph_rsp[h].valid && hart_pending[h] == 0) begin
        fail($sformatf("hart %0d port: response without a request", h));
      end
    end
  end

  // Host port: handshakes checked in the tasks; responses without a request here.
  always @(posedge clk) begin
    if (rst_n && host_pending == 0 && (axi_rsp.r_valid || axi_rsp.b_valid)) begin
      fail("host port: response without a request");
    end
  end

  `include "nj_dma_tb_bfm.svh"
  `include "nj_dma_tb_batch.svh"
  `include "nj_dma_tb_test_align.svh"
  `include "nj_dma_tb_test_cross4k.svh"
  `include "nj_dma_tb_test_shapes.svh"
  `include "nj_dma_tb_test_queue.svh"
  `include "nj_dma_tb_test_idwrap.svh"
  `include "nj_dma_tb_test_baddesc.svh"
  `include "nj_dma_tb_test_errors.svh"
  `include "nj_dma_tb_test_abort.svh"
  `include "nj_dma_tb_test_reset.svh"
  `include "nj_dma_tb_test_perf.svh"
  `include "nj_dma_tb_test_overlap.svh"
  `include "nj_dma_tb_test_abort_ids.svh"

  // Port servers: one process per port runs the accesses reg_access posts.
  bit srv_busy[9];
  bit srv_req[9];
  bit srv_done[9];
  bit srv_we[9];
  logic [11:0] srv_off[9];
  logic [31:0] srv_wdata[9];
  logic [31:0] srv_rdata[9];
  bit srv_err[9];

  for (genvar h = 0; h < NumHarts; h++) begin : gen_hart_srv
    initial begin
      logic [31:0] r;
      bit e;
      forever begin
        while (!(srv_req[h] && !srv_done[h])) @(negedge clk);
        hart_access(h, srv_we[h], srv_off[h], srv_wdata[h], r, e);
        srv_rdata[h] = r;
        srv_err[h] = e;
        srv_done[h] = 1'b1;
      end
    end
  end

  bit op_busy = 1'b0;
  bit op_req = 1'b0;
  bit op_done = 1'b0;
  int unsigned op_code;
  bit op_flag;
  string op_what;
  int unsigned op_max;

  initial begin : batch_srv
    forever begin
      while (!(op_req && !op_done)) @(negedge clk);
      case (op_code)
        1: launch_all_b(op_flag);
        2: account_b();
        3: wait_done_b(op_max);
        4: check_status_b();
        5: check_irqs_b();
        6: run_batch_b(op_flag, op_what);
        default: fail("unknown batch operation");
      endcase
      op_done = 1'b1;
    end
  end

  initial begin : host_srv
    logic [31:0] r;
    logic [1:0] resp;
    forever begin
      while (!(srv_req[HostSet] && !srv_done[HostSet])) @(negedge clk);
      host_access(srv_we[HostSet], srv_off[HostSet], srv_wdata[HostSet], r, resp);
      srv_rdata[HostSet] = r;
      srv_err[HostSet] = (resp != 2'b00);
      srv_done[HostSet] = 1'b1;
    end
  end

  initial begin
    int unsigned limit;
    for (int h = 0; h < NumHarts; h++) hart_pending[h] = 0;
    for (int p = 0; p < 9; p++) begin
      srv_busy[p] = 1'b0;
      srv_req[p] = 1'b0;
      srv_done[p] = 1'b0;
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    rm = new();
    agent = new("axi_d", u_axi_if);
    agent.cfg.fill = 1'b1;
    bfm_idle();
    init_memories();
    fork
      agent.run();
    join_none
    reset_dut(20);
    check_reset_state(test_name == "reset");
    case (test_name)
      "align": test_align();
      "cross4k": test_cross4k();
      "shapes": test_shapes();
      "queue": test_queue();
      "idwrap": test_idwrap();
      "baddesc": test_baddesc();
      "errors": test_errors();
      "abort": test_abort();
      "reset": test_reset();
      "contention": test_shapes();
      "perf": test_perf();
      "overlap": test_overlap();
      "abort_ids": test_abort_ids();
      "random": begin
        test_shapes();
        test_queue();
        test_errors();
      end
      default: fail({"unknown test ", test_name});
    endcase
    final_checks();
    if (errors == 0 && agent.errors == 0 && u_tcdm.errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d bench errors, %0d AXI protocol errors, %0d TCDM errors", errors,
               agent.errors, u_tcdm.errors);
    end
    $finish;
  end

  initial begin
    longint unsigned limit;
    if (!$value$plusargs("timeout=%d", limit)) limit = 5000000;
    wait (cyc >= limit);
    $display("TEST FAILED: timeout after %0d cycles", limit);
    $finish;
  end
endmodule
