// tb_ctrl: self-checking bench of the control block nj_ctrl, written from the registers
// chapter of the documentation.
//
// The host AXI4 port is driven by single-beat and burst tasks with random response
// backpressure, each hart port by its own nj_mem32 tasks. Checked: identification
// registers, BOOT_ADDR, reserved offsets answering SLVERR/err, WAKE of parked and running
// harts and the wake interrupt, EOC codes and the EOC host interrupt when every woken hart
// is done, interrupt enable and clear, MSIP, mtime (mtime_i, driven by the bench) and
// mtimecmp/mtip, the least mtimecmp with its settling flag (mtimecmp_min_o) and under the
// mie.MTIE mask (mtie_i, driven by the bench; tb_ctrl_mtie_tests.svh), meip, the barrier
// with three participants in several orders while other ports keep working, performance
// counters (enable, clear, snapshot) against event counts of the bench, concurrent random
// traffic from every port, and (tb_ctrl_tcdm_tests.svh) the registers of the TCDM, the power
// controller and the ECC log. CfgSel selects the configuration (dv/unit/ctrl_sensor_node
// sets it): with fewer than MaxHarts harts the bench runs the identification, least-mtimecmp,
// concurrent-access and absent-hart tests (tb_ctrl_absent_tests.svh). Plusargs: +seed=N.
`timescale 1ns / 1ps

module tb_ctrl #(
    parameter int unsigned CfgSel = nj_cfg_pkg::CfgSelEdgeMain
);
  import nj_pkg::*;

  localparam nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::cfg_select(CfgSel);
  localparam int unsigned N = Cfg.NumHarts;
  localparam logic [31:0] Win = Cfg.ClusterBase + 32'h8_0000;
  localparam logic [31:0] HartIdBase = 32'h0000_0040;

  // Register offsets (registers chapter).
  localparam logic [11:0] RegVersion = 12'h000;
  localparam logic [11:0] RegNumHarts = 12'h004;
  localparam logic [11:0] RegFlen = 12'h008;
  localparam logic [11:0] RegNumStreams = 12'h00c;
  localparam logic [11:0] RegTcdmBytes = 12'h010;
  localparam logic [11:0] RegTcdmBanks = 12'h014;
  localparam logic [11:0] RegL1Bytes = 12'h018;
  localparam logic [11:0] RegHartIdBase = 12'h01c;
  localparam logic [11:0] RegClusterBase = 12'h020;
  localparam logic [11:0] RegBootAddr = 12'h040;
  localparam logic [11:0] RegWake = 12'h044;
  localparam logic [11:0] RegWakeIrqStatus = 12'h048;
  localparam logic [11:0] RegWakeIrqClear = 12'h04c;
  localparam logic [11:0] RegHartStatus = 12'h050;
  localparam logic [11:0] RegRun = 12'h054;
  localparam logic [11:0] RegEoc = 12'h080;
  localparam logic [11:0] RegIrqStatus = 12'h0c0;
  localparam logic [11:0] RegIrqEnable = 12'h0c4;
  localparam logic [11:0] RegIrqClear = 12'h0c8;
  localparam logic [11:0] RegMsip = 12'h100;
  localparam logic [11:0] RegMtimeLo = 12'h140;
  localparam logic [11:0] RegMtimeHi = 12'h144;
  localparam logic [11:0] RegMtimecmp = 12'h180;
  localparam logic [11:0] RegBarrierMask = 12'h200;
  localparam logic [11:0] RegBarrierStatus = 12'h204;
  localparam logic [11:0] RegBarrier = 12'h208;
  localparam logic [11:0] RegPerfCtrl = 12'h300;
  localparam logic [11:0] RegPerfCore = 12'h400;
  localparam logic [11:0] RegPerfCluster = 12'h600;

  // ---------------------------------------------------------------------------------------
  // Clock, reset, DUT
  // ---------------------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  initial clk = 1'b0;
  always #1 clk = !clk;

  nj_axi_req_t axi_req;
  nj_axi_rsp_t axi_rsp;
  logic            [N-1:0] periph_req_valid;
  nj_mem32_req_t   [N-1:0] periph_req;
  logic            [N-1:0] periph_req_ready;
  nj_mem32_rsp_t   [N-1:0] periph_rsp;
  nj_hart_ctrl_t   [N-1:0] hart_ctrl;
  nj_hart_status_t [N-1:0] hart_status;
  nj_perf_event_t  [N-1:0] perf;
  logic            [N-1:0] irq_ext;
  logic            [63:0]  mtime_in;
  logic            [N-1:0] mtie;
  nj_ctrl_pkg::nj_ctrl_evt_t evt;
  nj_tcdm_cfg_t tcdm_cfg;
  nj_tcdm_ecc_evt_t tcdm_ecc;
  nj_tcdm_status_t tcdm_status;
  logic [15:0] qch_timeout;
  logic [63:0] mtime;
  logic [63:0] mtimecmp_min;
  logic mtimecmp_settling;
  logic irq_eoc;
  logic irq_dma;
  logic irq_err;

  nj_ctrl #(
      .Cfg(Cfg)
  ) u_ctrl (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .axi_req_i         (axi_req),
      .axi_rsp_o         (axi_rsp),
      .periph_req_valid_i(periph_req_valid),
      .periph_req_i      (periph_req),
      .periph_req_ready_o(periph_req_ready),
      .periph_rsp_o      (periph_rsp),
      .hart_ctrl_o       (hart_ctrl),
      .hart_status_i     (hart_status),
      .perf_i            (perf),
      .mtie_i            (mtie),
      .hart_id_base_i    (HartIdBase),
      .irq_ext_i         (irq_ext),
      .mtime_i           (mtime_in),
      .evt_i             (evt),
      .tcdm_cfg_o        (tcdm_cfg),
      .tcdm_ecc_i        (tcdm_ecc),
      .tcdm_status_i     (tcdm_status),
      .qch_timeout_o     (qch_timeout),
      .mtime_o           (mtime),
      .mtimecmp_min_o    (mtimecmp_min),
      .mtimecmp_settling_o(mtimecmp_settling),
      .irq_eoc_o         (irq_eoc),
      .irq_dma_o         (irq_dma),
      .irq_err_o         (irq_err)
  );

  int unsigned errors;
  int unsigned bp_pct;
  int unsigned cycle;

  task automatic fail(string msg);
    $display("ERROR t=%0t: %s", $time, msg);
    errors++;
  endtask

  task automatic expect_eq(string what, logic [31:0] got, logic [31:0] exp);
    if (got !== exp) fail($sformatf("%s: got %h expected %h", what, got, exp));
  endtask

  // ---------------------------------------------------------------------------------------
  // Host AXI4 manager tasks (the host port is used by one task at a time)
  // ---------------------------------------------------------------------------------------
  task automatic axi_write(logic [11:0] off, logic [31:0] data, output nj_axi_resp_e resp,
                           input logic [3:0] be = 4'hf);
    @(negedge clk);
    axi_req.aw = '0;
    axi_req.aw.id = 8'h3;
    axi_req.aw.addr = Win + 32'(off);
    axi_req.aw.size = 3'd2;
    axi_req.aw.burst = AxiBurstIncr;
    axi_req.aw_valid = 1'b1;
    axi_req.w.data = {data, data};
    axi_req.w.strb = off[2] ? {be, 4'h0} : {4'h0, be};
    axi_req.w.last = 1'b1;
    axi_req.w_valid = 1'b1;
    fork
      begin
        do @(posedge clk); while (!axi_rsp.aw_ready);
        @(negedge clk);
        axi_req.aw_valid = 1'b0;
      end
      begin
        do @(posedge clk); while (!axi_rsp.w_ready);
        @(negedge clk);
        axi_req.w_valid = 1'b0;
      end
    join
    do begin
      @(negedge clk);
      axi_req.b_ready = ($urandom_range(99) >= bp_pct);
      @(posedge clk);
    end while (!(axi_rsp.b_valid && axi_req.b_ready));
    if (axi_rsp.b.id != 8'h3) fail("host B ID");
    resp = axi_rsp.b.resp;
    @(negedge clk);
    axi_req.b_ready = 1'b0;
  endtask

  task automatic axi_read(logic [11:0] off, output logic [31:0] data, output nj_axi_resp_e resp);
    @(negedge clk);
    axi_req.ar = '0;
    axi_req.ar.id = 8'h5;
    axi_req.ar.addr = Win + 32'(off);
    axi_req.ar.size = 3'd2;
    axi_req.ar.burst = AxiBurstIncr;
    axi_req.ar_valid = 1'b1;
    do @(posedge clk); while (!axi_rsp.ar_ready);
    @(negedge clk);
    axi_req.ar_valid = 1'b0;
    do begin
      @(negedge clk);
      axi_req.r_ready = ($urandom_range(99) >= bp_pct);
      @(posedge clk);
    end while (!(axi_rsp.r_valid && axi_req.r_ready));
    if (axi_rsp.r.id != 8'h5) fail("host R ID");
    if (!axi_rsp.r.last) fail("host R last missing on a single beat");
    data = off[2] ? axi_rsp.r.data[63:32] : axi_rsp.r.data[31:0];
    resp = axi_rsp.r.resp;
    @(negedge clk);
    axi_req.r_ready = 1'b0;
  endtask

  task automatic hwr(logic [11:0] off, logic [31:0] data);
    nj_axi_resp_e resp;
    axi_write(off, data, resp);
    if (resp != AxiRespOkay) fail($sformatf("host write %h: resp %0d", off, resp));
  endtask

  task automatic hrd(logic [11:0] off, output logic [31:0] data);
    nj_axi_resp_e resp;
    axi_read(off, data, resp);
    if (resp != AxiRespOkay) fail($sformatf("host read %h: resp %0d", off, resp));
  endtask

  task automatic hexpect(logic [11:0] off, logic [31:0] exp);
    logic [31:0] d;
    hrd(off, d);
    expect_eq($sformatf("host read %h", off), d, exp);
  endtask

  // A 4-beat 64-bit INCR read: each beat carries two registers.
  task automatic axi_read_burst64(logic [11:0] off, output logic [63:0] data[4]);
    @(negedge clk);
    axi_req.ar = '0;
    axi_req.ar.id = 8'h9;
    axi_req.ar.addr = Win + 32'(off);
    axi_req.ar.size = 3'd3;
    axi_req.ar.len = 8'd3;
    axi_req.ar.burst = AxiBurstIncr;
    axi_req.ar_valid = 1'b1;
    do @(posedge clk); while (!axi_rsp.ar_ready);
    @(negedge clk);
    axi_req.ar_valid = 1'b0;
    for (int n = 0; n < 4; n++) begin
      do begin
        @(negedge clk);
        axi_req.r_ready = ($urandom_range(99) >= bp_pct);
        @(posedge clk);
      end while (!(axi_rsp.r_valid && axi_req.r_ready));
      data[n] = axi_rsp.r.data;
      if (axi_rsp.r.resp != AxiRespOkay) fail("burst read resp");
      if (axi_rsp.r.last != (n == 3)) fail("burst read last");
    end
    @(negedge clk);
    axi_req.r_ready = 1'b0;
  endtask

  // ---------------------------------------------------------------------------------------
  // Hart port tasks (one access at a time per hart; harts run concurrently)
  // ---------------------------------------------------------------------------------------
  task automatic hart_access(int unsigned h, logic we, logic [31:0] addr, logic [31:0] wdata,
                             output logic [31:0] rdata, output logic err,
                             output int unsigned latency);
    int unsigned t0;
    @(negedge clk);
    periph_req[h].addr = addr;
    periph_req[h].we = we;
    periph_req[h].be = 4'hf;
    periph_req[h].wdata = wdata;
    periph_req_valid[h] = 1'b1;
    do @(posedge clk); while (!periph_req_ready[h]);
    t0 = cycle;
    @(negedge clk);
    periph_req_valid[h] = 1'b0;
    do @(posedge clk); while (!periph_rsp[h].valid);
    latency = cycle - t0;
    rdata = periph_rsp[h].rdata;
    err = periph_rsp[h].err;
  endtask

  task automatic hart_write(int unsigned h, logic [11:0] off, logic [31:0] data);
    logic [31:0] rd;
    logic err;
    int unsigned lat;
    hart_access(h, 1'b1, Win + 32'(off), data, rd, err, lat);
    if (err) fail($sformatf("hart %0d write %h: err", h, off));
  endtask

  task automatic hart_read(int unsigned h, logic [11:0] off, output logic [31:0] data);
    logic err;
    int unsigned lat;
    hart_access(h, 1'b0, Win + 32'(off), '0, data, err, lat);
    if (err) fail($sformatf("hart %0d read %h: err", h, off));
  endtask

  // ---------------------------------------------------------------------------------------
  // Cycle counter, barrier release monitor
  // ---------------------------------------------------------------------------------------

  always @(posedge clk) begin : proc_cycle
    cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------
  task automatic test_ident();
    logic [63:0] beats[4];
    hexpect(RegVersion, 32'h0001_0000);
    hexpect(RegNumHarts, Cfg.NumHarts);
    hexpect(RegFlen, Cfg.Flen);
    hexpect(RegNumStreams, Cfg.NumStreams);
    hexpect(RegTcdmBytes, Cfg.TcdmBytes);
    hexpect(RegTcdmBanks, Cfg.TcdmBanks);
    hexpect(RegL1Bytes, Cfg.L1Bytes);
    hexpect(RegHartIdBase, HartIdBase);
    hexpect(RegClusterBase, Cfg.ClusterBase);
    hexpect(RegBootAddr, Cfg.BootAddrReset);
    // Two registers per 64-bit beat, lower offset on lanes [31:0].
    axi_read_burst64(RegVersion, beats);
    expect_eq("burst beat 0 lo", beats[0][31:0], 32'h0001_0000);
    expect_eq("burst beat 0 hi", beats[0][63:32], Cfg.NumHarts);
    expect_eq("burst beat 1 lo", beats[1][31:0], Cfg.Flen);
    expect_eq("burst beat 1 hi", beats[1][63:32], Cfg.NumStreams);
    expect_eq("burst beat 3 hi", beats[3][63:32], HartIdBase);
    // Writes to read-only registers are ignored and answer OKAY.
    hwr(RegNumHarts, 32'hdead_beef);
    hexpect(RegNumHarts, Cfg.NumHarts);
  endtask

  task automatic test_errors();
    nj_axi_resp_e resp;
    logic [31:0] d;
    logic err;
    int unsigned lat;
    axi_read(12'h638, d, resp);
    if (resp != AxiRespSlverr) fail("reserved read 0x638 did not answer SLVERR");
    axi_write(12'h700, 32'h1, resp);
    if (resp != AxiRespSlverr) fail("reserved write 0x700 did not answer SLVERR");
    hart_access(1, 1'b0, Win + 32'hb00, '0, d, err, lat);
    if (!err) fail("hart read of reserved offset 0xb00 did not answer err");
    hart_access(1, 1'b0, Cfg.ClusterBase + 32'h8_1000, '0, d, err, lat);
    if (!err || (d != 0)) fail("hart read of the DMA window did not answer err");
    hart_access(2, 1'b0, Win + 32'(RegVersion), '0, d, err, lat);
    expect_eq("hart read VERSION", d, 32'h0001_0000);
    if (lat != 4) fail($sformatf("hart register read latency %0d, documented 4", lat));
    hart_access(2, 1'b1, Win + 32'(RegMsip) + 4 * 7, 32'h0, d, err, lat);
    if (lat != 3) fail($sformatf("hart register write latency %0d, documented 3", lat));
  endtask

  task automatic test_wake_eoc();
    logic [31:0] d;
    // Boot address and wake of two parked harts.
    hwr(RegBootAddr, Cfg.ClusterBase + 32'h100);
    for (int h = 0; h < N; h++) begin
      if (hart_ctrl[h].run) fail($sformatf("hart %0d runs before WAKE", h));
    end
    hwr(RegIrqEnable, 32'h1);
    hwr(RegWake, 32'h05);
    repeat (3) @(posedge clk);
    for (int h = 0; h < N; h++) begin
      logic exp_run = (h == 0) || (h == 2);
      if (hart_ctrl[h].run != exp_run) fail($sformatf("hart %0d run %b", h, hart_ctrl[h].run));
      if (exp_run && (hart_ctrl[h].boot_addr != Cfg.ClusterBase + 32'h100)) begin
        fail($sformatf("hart %0d boot_addr %h", h, hart_ctrl[h].boot_addr));
      end
    end
    hexpect(RegRun, 32'h05);
    if (hart_ctrl[0].wake_irq) fail("wake of a parked hart raised wake_irq");
    // Wake of a running hart: wake interrupt, cleared by software.
    hwr(RegWake, 32'h01);
    repeat (3) @(posedge clk);
    if (!hart_ctrl[0].wake_irq) fail("wake of a running hart did not raise wake_irq");
    hexpect(RegWakeIrqStatus, 32'h01);
    hart_write(0, RegWakeIrqClear, 32'h01);
    repeat (3) @(posedge clk);
    if (hart_ctrl[0].wake_irq) fail("WAKE_IRQ_CLEAR did not clear wake_irq");
    // EOC: the interrupt waits for every woken hart.
    hart_write(0, RegEoc + 12'h0, 32'h0000_0123);
    repeat (5) @(posedge clk);
    if (irq_eoc) fail("EOC interrupt with hart 2 not done");
    hexpect(RegEoc + 12'h0, 32'h8000_0123);
    hart_write(2, RegEoc + 12'h8, 32'h8000_0042);
    repeat (5) @(posedge clk);
    if (!irq_eoc) fail("EOC interrupt missing when all woken harts are done");
    hexpect(RegEoc + 12'h8, 32'h8000_0042);
    hexpect(RegIrqStatus, 32'h1);
    hrd(RegHartStatus, d);
    expect_eq("HART_STATUS done", d[31:24], 8'h05);
    hwr(RegIrqClear, 32'h1);
    repeat (4) @(posedge clk);
    if (irq_eoc) fail("IRQ_CLEAR did not drop the EOC interrupt");
    // A new wake clears done; the next completion raises a new event.
    hwr(RegWake, 32'h04);
    repeat (3) @(posedge clk);
    hexpect(RegEoc + 12'h8, 32'h0000_0042);
    hart_write(2, RegEoc + 12'h8, 32'h7);
    repeat (5) @(posedge clk);
    if (!irq_eoc) fail("second EOC event missing");
    hwr(RegIrqClear, 32'h1);
    // Disabled interrupt: status set, output low.
    hwr(RegIrqEnable, 32'h0);
    hwr(RegWake, 32'h04);
    hart_write(2, RegEoc + 12'h8, 32'h8);
    repeat (5) @(posedge clk);
    if (irq_eoc) fail("disabled EOC interrupt reached the output");
    hexpect(RegIrqStatus, 32'h1);
    hwr(RegIrqClear, 32'h1);
    hwr(RegIrqEnable, 32'h1);
  endtask

  task automatic test_msip_timer();
    logic [31:0] lo;
    logic [31:0] hi;
    hwr(RegMsip + 4 * 3, 32'h1);
    repeat (2) @(posedge clk);
    if (!hart_ctrl[3].msip) fail("MSIP[3] did not raise msip");
    for (int h = 0; h < N; h++) begin
      if ((h != 3) && hart_ctrl[h].msip) fail($sformatf("msip of hart %0d", h));
    end
    hart_write(5, RegMsip + 4 * 3, 32'h0);
    repeat (2) @(posedge clk);
    if (hart_ctrl[3].msip) fail("MSIP[3] write 0 did not clear msip");
    // mtimecmp resets to all ones: no timer interrupt.
    for (int h = 0; h < N; h++) begin
      if (hart_ctrl[h].mtip) fail($sformatf("mtip of hart %0d after reset", h));
    end
    hrd(RegMtimeLo, lo);
    hrd(RegMtimeHi, hi);
    hwr(RegMtimecmp + 8 * 1 + 4, 32'hffff_ffff);
    hwr(RegMtimecmp + 8 * 1, lo + 5);
    hwr(RegMtimecmp + 8 * 1 + 4, hi);
    for (int e = 0; e < 4; e++) begin
      repeat (6) @(negedge clk);
      mtime_in = mtime_in + 64'd1;
    end
    repeat (6) @(posedge clk);
    if (hart_ctrl[1].mtip) fail("mtip before mtime reached mtimecmp");
    repeat (6) @(negedge clk);
    mtime_in = mtime_in + 64'd1;
    repeat (6) @(posedge clk);
    if (!hart_ctrl[1].mtip) fail("mtip missing at mtime == mtimecmp");
    hexpect(RegMtimeLo, lo + 5);
    hwr(RegMtimecmp + 8 * 1, lo + 100);
    repeat (6) @(posedge clk);
    if (hart_ctrl[1].mtip) fail("mtip stayed after mtimecmp moved up");
    // meip follows irq_ext_i.
    irq_ext = 8'h81;
    repeat (3) @(posedge clk);
    if (!hart_ctrl[0].meip || !hart_ctrl[7].meip || hart_ctrl[1].meip) fail("meip");
    irq_ext = '0;
  endtask

  // Least mtimecmp (registers chapter, MTIMECMP): mtimecmp_min_o is the least MTIMECMP of
  // the present harts, mtimecmp_settling_o is high from the cycle after a write until the
  // output shows it (the bound checker asserts that the output changes only while the flag
  // is high, and equals the least value whenever it is low). Writes of random values (some
  // equal, one zero) to each present hart, each followed by the expected least value within
  // 6 cycles of its response; writes to absent harts change nothing; then all ones again.
  task automatic test_mtimecmp_min();
    logic [63:0] cmp[nj_cfg_pkg::MaxHarts];
    logic [63:0] least;
    int unsigned n;
    if ((mtimecmp_min !== '1) || mtimecmp_settling) fail("least mtimecmp not all ones at reset");
    for (int h = 0; h < nj_cfg_pkg::MaxHarts; h++) cmp[h] = '1;
    for (int r = 0; r < 3 * N; r++) begin
      automatic int unsigned h = $urandom_range(nj_cfg_pkg::MaxHarts - 1);
      automatic logic [63:0] v = {$urandom(), $urandom()};
      if (r == 2) v = '0;
      if ((r % 4) == 3) v = cmp[$urandom_range(N-1)];
      hwr(RegMtimecmp + 12'(8 * h) + 12'h4, v[63:32]);
      hwr(RegMtimecmp + 12'(8 * h), v[31:0]);
      if (h < N) cmp[h] = v;
      least = '1;
      for (int k = 0; k < N; k++) if (cmp[k] < least) least = cmp[k];
      n = 0;
      while ((mtimecmp_settling || (mtimecmp_min !== least)) && (n < 6)) begin
        @(negedge clk);
        n++;
      end
      if (mtimecmp_min !== least) begin
        fail($sformatf("least mtimecmp %h, expected %h (hart %0d written)", mtimecmp_min, least, h
             ));
      end
      if (mtimecmp_settling) fail("mtimecmp settling flag stuck");
    end
    for (int h = 0; h < N; h++) begin
      hwr(RegMtimecmp + 12'(8 * h) + 12'h4, 32'hffff_ffff);
      hwr(RegMtimecmp + 12'(8 * h), 32'hffff_ffff);
    end
    repeat (6) @(negedge clk);
    if ((mtimecmp_min !== '1) || mtimecmp_settling) fail("least mtimecmp not all ones again");
  endtask

  // Barrier: participants 1, 4 and 6 arrive in order `order`; hart 0 and the host keep
  // accessing registers meanwhile.
  task automatic test_barrier_episode(int unsigned order[3], int unsigned expect_count);
    logic [31:0] rd[3];
    int unsigned done_cycle[3];
    fork
      begin
        for (int i = 0; i < 3; i++) begin
          automatic int unsigned k = i;
          fork
            begin
              logic err;
              int unsigned lat;
              repeat (k * 7) @(posedge clk);
              hart_access(order[k], 1'b0, Win + 32'(RegBarrier), '0, rd[k], err, lat);
              done_cycle[k] = cycle;
              if (err) fail("barrier read err");
            end
          join_none
        end
        wait fork;
      end
      begin
        logic [31:0] d;
        repeat (4) @(posedge clk);
        // Non-participant and host reads return at once and are not blocked.
        hart_read(0, RegBarrier, d);
        expect_eq("non-participant barrier read", d, expect_count - 1);
        hrd(RegBarrierStatus, d);
        hexpect(RegVersion, 32'h0001_0000);
      end
    join
    for (int k = 0; k < 3; k++) begin
      expect_eq($sformatf("barrier count seen by hart %0d", order[k]), rd[k], expect_count);
      if (done_cycle[k] != done_cycle[0]) fail("barrier responses not in the same cycle");
    end
  endtask

  task automatic test_barrier();
    int unsigned o1[3] = '{1, 4, 6};
    int unsigned o2[3] = '{6, 1, 4};
    int unsigned o3[3] = '{4, 6, 1};
    hwr(RegBarrierMask, 32'h52);
    test_barrier_episode(o1, 1);
    test_barrier_episode(o2, 2);
    test_barrier_episode(o3, 3);
    hexpect(RegBarrier, 32'd3);
    hwr(RegBarrierMask, 32'hff);
  endtask

  task automatic test_counters();
    int unsigned n_cycles;
    int unsigned n_instret;
    int unsigned n_corr;
    logic [31:0] lo;
    logic [31:0] hi;
    hwr(RegPerfCtrl, 32'h3);  // enable and clear
    repeat (4) @(posedge clk);
    n_cycles = 0;
    n_instret = 0;
    n_corr = 0;
    for (int c = 0; c < 300; c++) begin
      @(negedge clk);
      perf[2].cycle_active = ($urandom_range(3) != 0);
      perf[2].instr_retired = $urandom_range(1);
      tcdm_ecc.corr_count = 6'($urandom_range(3));
      n_cycles += perf[2].cycle_active;
      n_instret += perf[2].instr_retired;
      n_corr += tcdm_ecc.corr_count;
    end
    @(negedge clk);
    perf[2] = '0;
    evt = '0;
    tcdm_ecc = '0;
    repeat (10) @(posedge clk);
    hwr(RegPerfCtrl, 32'h5);  // enable and snapshot
    hrd(RegPerfCore + 12'h80 + 12'h00, lo);
    hrd(RegPerfCore + 12'h80 + 12'h04, hi);
    expect_eq("PERF_CORE[2].CYCLES", lo, n_cycles);
    expect_eq("PERF_CORE[2].CYCLES hi", hi, 0);
    hrd(RegPerfCore + 12'h80 + 12'h08, lo);
    expect_eq("PERF_CORE[2].INSTRET", lo, n_instret);
    hrd(RegPerfCluster + 12'h18, lo);
    expect_eq("PERF_CLUSTER.ECC_CORR", lo, n_corr);
    hrd(RegPerfCore + 12'h00, lo);
    expect_eq("PERF_CORE[0].CYCLES (no events)", lo, 0);
    // Disabled counters do not count.
    hwr(RegPerfCtrl, 32'h0);
    repeat (2) @(posedge clk);
    perf[2].cycle_active = 1'b1;
    repeat (50) @(posedge clk);
    perf[2].cycle_active = 1'b0;
    repeat (5) @(posedge clk);
    hwr(RegPerfCtrl, 32'h4);
    hrd(RegPerfCore + 12'h80, lo);
    expect_eq("PERF_CORE[2].CYCLES while disabled", lo, n_cycles);
    hwr(RegPerfCtrl, 32'h1);
  endtask

  // Every hart reads identification registers at random while the host does the same.
  task automatic test_concurrent();
    fork
      for (int h = 0; h < N; h++) begin
        automatic int unsigned hh = h;
        fork
          for (int i = 0; i < 20; i++) begin
            logic [31:0] d;
            repeat ($urandom_range(3)) @(posedge clk);
            hart_read(hh, RegNumStreams, d);
            expect_eq($sformatf("hart %0d concurrent read", hh), d, Cfg.NumStreams);
          end
        join_none
      end
      for (int i = 0; i < 20; i++) hexpect(RegTcdmBanks, Cfg.TcdmBanks);
    join
    wait fork;
  endtask

  `include "tb_ctrl_tcdm_tests.svh"
  `include "tb_ctrl_absent_tests.svh"
  `include "tb_ctrl_mtie_tests.svh"

  initial begin : proc_main
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    bp_pct = 40;
    cycle = 0;
    axi_req = '0;
    periph_req_valid = '0;
    periph_req = '0;
    hart_status = '0;
    perf = '0;
    irq_ext = '0;
    mtime_in = '0;
    mtie = '1;
    evt = '0;
    tcdm_ecc = '0;
    tcdm_status = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    if (N == nj_cfg_pkg::MaxHarts) begin
      test_ident();
      test_errors();
      test_wake_eoc();
      test_mtimecmp_min();
      test_mtie_mask();
      test_msip_timer();
      test_barrier();
      test_counters();
      test_concurrent();
      test_tcdm_regs();
      test_gated_counter();
      test_ecc_log();
    end else begin
      test_ident();
      test_mtimecmp_min();
      test_mtie_mask();
      test_concurrent();
      test_absent_harts();
    end
    // Reset clears run, and BOOT_ADDR returns to its reset value.
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    for (int h = 0; h < N; h++) begin
      if (hart_ctrl[h].run) fail($sformatf("hart %0d runs after reset", h));
    end
    hexpect(RegBootAddr, Cfg.BootAddrReset);
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin : proc_timeout
    #(2ms);
    $display("TEST FAILED: timeout");
    $fatal(1);
  end

endmodule
