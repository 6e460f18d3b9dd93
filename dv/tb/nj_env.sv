// nj_env: the top-level environment. Builds the agents, the interrupt monitor, the trace
// monitors and the memory scoreboard, starts the host program (+host=<so>, +image=<bin>,
// +test_dir=<dir>), serves it until it returns, then drains the traces, compares the final
// memory, checks every scoreboard and agent, writes the cover counts and ends the test with
// TEST PASSED or TEST FAILED. A watchdog (+timeout_us=<n>, default 20000) fails a hung test.
// The host agent's port checker (host.port) checks every answer of the host slave, across an
// ndmreset too; its errors fail the test.
class nj_env #(
    int unsigned DmaDW = 512,
    int unsigned NumHarts = 8
);
  nj_axi_host_agent host;
  nj_axi_mem_agent #(.DW(64), .IW(8)) narrow;
  nj_axi_mem_agent #(.DW(DmaDW), .IW(4)) dma;
  nj_irq_monitor irq;
  nj_trace_monitor tmon[NumHarts];
  nj_mem_sb msb;
  int unsigned cfg_sel;
  int unsigned cluster_base;

  function new(
  virtual nj_axi_if #(
      .DW(64),
      .IW(4)
  ) s_vif,
               virtual nj_axi_if #(
                   .DW(64),
                   .IW(8)
               ) m_vif,
               virtual nj_axi_if #(
                   .DW(DmaDW),
                   .IW(4)
               ) d_vif,
               virtual nj_irq_if irq_vif,
               virtual nj_tb_ctl_if ctl_vif, virtual nj_trace_if trace_vifs[NumHarts],
               int unsigned cfg_sel, int unsigned cluster_base);
    this.cfg_sel = cfg_sel;
    this.cluster_base = cluster_base;
    irq = new(irq_vif);
    host = new(s_vif, irq, ctl_vif);
    narrow = new("axi_m", m_vif);
    dma = new("axi_d", d_vif);
    host.narrow = narrow;
    host.soc_mem[0] = narrow;
    host.soc_mem[1] = dma;
    for (int h = 0; h < NumHarts; h++) tmon[h] = new(trace_vifs[h], h);
    msb = new(host);
  endfunction

  function void fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "TEST FAILED: %s", reason);
  endfunction

  task automatic watchdog(int unsigned us);
    repeat (us) #1us;
    fail($sformatf("timeout after %0d us of simulated time (host accesses %0d)", us, host.accesses
         ));
  endtask

  function void dump_cover();
    int fd;
    fd = $fopen("cover_counts.txt", "w");
    if (fd == 0) return;
    host.cov.dump(fd);
    narrow.cov.dump(fd);
    dma.cov.dump(fd);
    irq.dump(fd);
    if (host.dmi != null) host.dmi.dump(fd);
    if (host.qch != null) host.qch.dump(fd);
    $fdisplay(fd, "env.ndmreset_host_spanned %0d", host.ndm_spanned);
    $fdisplay(fd, "trace.fp_ooo_wb %0d", nj_sb_cover(0));
    $fdisplay(fd, "trace.int_late_wb %0d", nj_sb_cover(1));
    $fdisplay(fd, "trace.irq_taken %0d", nj_sb_cover(2));
    $fdisplay(fd, "trace.stream_pop %0d", nj_sb_cover(3));
    $fdisplay(fd, "trace.irq_taken.msi %0d", nj_sb_cover(4));
    $fdisplay(fd, "trace.irq_taken.mti %0d", nj_sb_cover(5));
    $fdisplay(fd, "trace.irq_taken.mei %0d", nj_sb_cover(6));
    $fdisplay(fd, "trace.irq_taken.local %0d", nj_sb_cover(7));
    $fdisplay(fd, "trace.irq_nested %0d", nj_sb_cover(8));
    $fdisplay(fd, "trace.irq_in_wfi %0d", nj_sb_cover(9));
    $fdisplay(fd, "tcdm.bank_sb_reads %0d", bank_sb_reads);
    $fdisplay(fd, "axi_s.burst_write %0d", host.bursts_written);
    $fdisplay(fd, "env.reset_under_traffic %0d", host.resets);
    $fclose(fd);
  endfunction

  // ---- DMA port: the model's memory settings, final comparison, bandwidth figures -------
  function void dma_model_setup();
    nj_sb_dma_fill(int'(dma.cfg.fill));
    foreach (dma.cfg.err_ranges[i]) begin
      nj_sb_dma_err_range(int'(dma.cfg.err_ranges[i].lo), int'(dma.cfg.err_ranges[i].hi),
                          int'(dma.cfg.err_ranges[i].resp));
    end
  endfunction

  // Every byte the DMA wrote into the port's memory against the model, then the bytes the
  // model wrote that the design did not. With +axi_d_perf the R and W throughput in beats
  // per SoC cycle (first AR to last R beat, first AW to last W beat) are printed as PERF
  // lines; +axi_d_perf_min_rd=<x> / +axi_d_perf_min_wr=<x> fail the test below x (at
  // edge_main, the configuration the requirement states the target for).
  function void dma_mem_check();
    real rd_bw;
    real wr_bw;
    real min_bw;
    foreach (dma.mem[a]) void'(nj_sb_dma_ext_check(int'(a), int'(dma.mem[a])));
    void'(nj_sb_dma_ext_final());
    if (!$test$plusargs("axi_d_perf")) return;
    rd_bw = (dma.r_beats == 0) ? 0.0 :
        real'(dma.r_beats) / real'(dma.r_last - dma.ar_first + 1);
    wr_bw = (dma.w_beats == 0) ? 0.0 :
        real'(dma.w_beats) / real'(dma.w_last - dma.aw_first + 1);
    $display("PERF dma_bw_read_beats_per_soc_cycle %0.4f", rd_bw);
    $display("PERF dma_bw_read_beats %0d", dma.r_beats);
    $display("PERF dma_bw_read_soc_cycles %0d", dma.r_last - dma.ar_first + 1);
    $display("PERF dma_bw_write_beats_per_soc_cycle %0.4f", wr_bw);
    $display("PERF dma_bw_write_beats %0d", dma.w_beats);
    $display("PERF dma_bw_write_soc_cycles %0d", dma.w_last - dma.aw_first + 1);
    // The requirement states the target at edge_main only.
    if (cfg_sel != 0) return;
    if ($value$plusargs("axi_d_perf_min_rd=%f", min_bw) && rd_bw < min_bw) begin
      dma.error($sformatf(
                "read throughput %0.4f beats per SoC cycle below the target %0.2f", rd_bw, min_bw));
    end
    if ($value$plusargs("axi_d_perf_min_wr=%f", min_bw) && wr_bw < min_bw) begin
      dma.error($sformatf("write throughput %0.4f beats per SoC cycle below %0.2f", wr_bw, min_bw));
    end
  endfunction

  // +ext_image=<njx>: code and data in external memory, into the narrow master's memory
  // agent and the model; the agent's error ranges also go to the model (instruction fetches
  // there fault).
  function void load_ext();
    string path;
    int n;
    int a;
    int d;
    foreach (narrow.cfg.err_ranges[i]) begin
      nj_sb_ext_err(int'(narrow.cfg.err_ranges[i].lo), int'(narrow.cfg.err_ranges[i].hi));
    end
    if (!$value$plusargs("ext_image=%s", path)) return;
    n = nj_sb_ext_image(path);
    if (n < 0) fail({"cannot read the external image ", path});
    for (int i = 0; i < n; i++) begin
      void'(nj_sb_ext_byte(i, a, d));
      narrow.mem[32'(a)] = 8'(d);
    end
    $display("ENV: %0d bytes of external image loaded", n);
  endfunction

  // Each ndmreset (the SoC-side system reset asserted without a reset request of the host
  // program) marks the SoC memory models' records.
  task automatic mark_ndmresets();
    forever begin
      @(negedge host.ctl.soc_sys_rst_n);
      if (host.ctl.rst_req !== 1'b1) begin
        narrow.mark();
        dma.mark();
      end
    end
  endtask

  task automatic run();
    string so_path;
    string image;
    string test_dir;
    int unsigned timeout_us = 20000;
    int unsigned errors = 0;
    string reasons = "";
    if (!$value$plusargs("host=%s", so_path)) fail("no +host=<shared object>");
    if (!$value$plusargs("image=%s", image)) fail("no +image=<kernel image>");
    if (!$value$plusargs("test_dir=%s", test_dir)) test_dir = ".";
    void'($value$plusargs("timeout_us=%d", timeout_us));
    void'(nj_sb_init(int'(cfg_sel), 0));
    dma_model_setup();
    load_ext();
    if (nj_host_start(so_path, image, test_dir, cfg_sel, cluster_base) != 0) begin
      fail("cannot start the host program");
    end
    fork
      irq.run();
      narrow.run();
      dma.run();
      watchdog(timeout_us);
    join_none
    if (host.qch != null) begin
      host.qch.soc_mems.push_back(narrow);
      host.qch.soc_mems.push_back(dma);
      fork
        host.qch.run();
      join_none
    end
    fork
      mark_ndmresets();
    join_none
    for (int h = 0; h < NumHarts; h++) begin
      automatic int hh = h;
      fork
        tmon[hh].run();
      join_none
    end
    host.run();
    nj_host_join();
    // The final checks read the TCDM through the host slave: the cluster must run.
    if (host.qch != null && host.qch.stopped) begin
      longint c;
      int r;
      host.qch.error("the host program ended with the cluster in Q_STOPPED");
      host.qch.release_stop(100000, c, r);
    end
    // Let outstanding trace records and write-backs arrive.
    repeat (500) @(posedge host.vif.clk);
    msb.run();
    dma_mem_check();
    errors = nj_sb_final();
    if (errors) reasons = {reasons, $sformatf(" %0d scoreboard mismatches;", errors)};
    if (host.host_rc != 0)
      reasons = {reasons, $sformatf(" host program returned %0d;", host.host_rc)};
    if (nj_host_fail_reason_sv() != "") reasons = {reasons, " ", nj_host_fail_reason_sv(), ";"};
    if (host.errors) reasons = {reasons, $sformatf(" %0d host agent errors;", host.errors)};
    if (host.port.errors) begin
      reasons = {reasons, $sformatf(" %0d host-port answer errors;", host.port.errors)};
    end
    if (narrow.errors) reasons = {reasons, $sformatf(" %0d axi_m protocol errors;", narrow.errors)};
    if (dma.errors) reasons = {reasons, $sformatf(" %0d axi_d protocol errors;", dma.errors)};
    if (host.qch != null && host.qch.all_errors())
      reasons = {reasons, $sformatf(" %0d Q-channel agent errors;", host.qch.all_errors())};
    if (host.dmi != null && host.dmi.errors)
      reasons = {reasons, $sformatf(" %0d DMI agent errors;", host.dmi.errors)};
    if (irq.errors) reasons = {reasons, " unexpected error interrupt;"};
    if (msb.errors) reasons = {reasons, $sformatf(" %0d final-memory read errors;", msb.errors)};
    if (msb.mismatches) begin
      reasons = {
        reasons, $sformatf(" %0d final-memory words differ from the model;", msb.mismatches)
      };
    end
    if (bank_sb_errors) begin
      reasons = {
        reasons, $sformatf(" %0d TCDM bank reads differ from the last write;", bank_sb_errors)
      };
    end
    dump_cover();
    $display("ENV: %0d host accesses, axi_m bursts outstanding at end %0d", host.accesses,
             narrow.busy());
    $display("ENV: TCDM bank scoreboard checked %0d reads, %0d mismatches", bank_sb_reads,
             bank_sb_errors);
    if (reasons != "") fail(reasons);
    $display("TEST PASSED");
    $finish;
  endtask
endclass
