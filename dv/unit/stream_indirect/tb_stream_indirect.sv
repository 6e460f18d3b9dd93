// tb_stream_indirect: unit bench of the stream units' indirect mode (gather and scatter).
//
// The bench instantiates the core complex's stream ring: Cfg.NumStreams units nj_stream
// and one nj_stream_port_mux per TCDM port (port p carries unit p's requests and the index
// fetches that unit p - 1 lends onto it), on a banked TCDM model with random grants and the
// fixed two-cycle response latency. Expected values come from the bench's reference of the
// stream chapter (nj_sidx_tb_ref.svh): the affine walk of the index addresses, the index
// words fetched (one fetch per change of word along the walk), the element addresses
// data_base + (index << SHIFT) without wrap, configuration errors, error elements and the
// data of every element from the memory model; for scatters the written address, byte
// enables and data in index order. Requests are classified by address region (each unit
// has its own index and write regions; all read data lies in one region above them), so
// every request of every port is checked against the unit that must have made it, and an
// index fetch also against the port it may use (own or partner). The bench plays the FP
// subsystem's side of every unit (pops, reservations and pushes with random gaps, flushes)
// and the core's configuration port. Inputs are driven at the falling edge; handshakes and
// the model are sampled at the rising edge. Tests (+test=): see nj_sidx_tb_tests.svh.
// The test sequence, the configuration driver, the FP subsystem side and the memory model
// draw from generators of their own (nj_tb_rand_pkg), seeded from +seed= and their names.
`ifndef NJ_CFG_SEL
`define NJ_CFG_SEL 0
`endif
module tb_stream_indirect;
  import nj_pkg::*;

  localparam nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::cfg_select(`NJ_CFG_SEL);
  localparam int unsigned N = Cfg.NumStreams;
  localparam int unsigned Dims = Cfg.StreamDims;
  localparam int unsigned Flen = Cfg.Flen;
  localparam int unsigned ElemBytes = Flen / 8;
  localparam int unsigned Depth = Cfg.StreamFifoDepth;
  localparam logic [31:0] TcdmBase = Cfg.ClusterBase;
  localparam logic [31:0] TcdmBytes = Cfg.TcdmBytes;
  // Address regions (byte offsets in the TCDM): unit n's index arrays at n * RegionBytes,
  // unit n's scatter targets at TcdmBytes / 4 + n * RegionBytes, read data (gathers and
  // the affine reads of busy partners) in the upper half, which nothing writes.
  localparam logic [31:0] RegionBytes = TcdmBytes / 16;
  localparam logic [31:0] RdOffset = TcdmBytes / 2;
  localparam logic [31:0] RdBytes = TcdmBytes / 2;

  localparam int unsigned StBusy = 0;
  localparam int unsigned StShadow = 1;
  localparam int unsigned StDone = 2;
  localparam int unsigned StError = 3;
  localparam int unsigned RegStatus = 0;
  localparam int unsigned RegRepeat = 1;
  localparam int unsigned RegBound = 2;
  localparam int unsigned RegStride = 6;
  localparam int unsigned RegIdxCfg = 10;
  localparam int unsigned RegDataBase = 11;
  localparam int unsigned RegRptr = 24;
  localparam int unsigned RegWptr = 28;
  localparam logic [31:0] IdxCfgMask = 32'h0000_0173;
  localparam logic [31:0] IdxIndirect = 32'h0000_0100;

  // Expected port of a unit's index fetches.
  localparam int unsigned PortAny = 0;
  localparam int unsigned PortOwn = 1;
  localparam int unsigned PortPartner = 2;

  // ---------------------------------------------------------------------------------------
  // Ring of stream units, port muxes and the TCDM model
  // ---------------------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic scfg_valid[N];
  nj_scfg_req_t scfg_req[N];
  logic scfg_ready[N];
  nj_scfg_rsp_t scfg_rsp[N];
  logic own_req_valid[N];
  nj_tcdm_req_t own_req[N];
  logic own_gnt[N];
  nj_tcdm_rsp_t own_rsp[N];
  logic lend_req_valid[N];
  nj_tcdm_req_t lend_req[N];
  logic lend_gnt[N];
  nj_tcdm_rsp_t lend_rsp[N];
  logic lend_ok[N];
  logic port_busy[N];
  logic port_req_valid[N];
  nj_tcdm_req_t port_req[N];
  logic port_gnt[N];
  nj_tcdm_rsp_t port_rsp[N];
  logic port_rsp_we[N];
  logic rd_valid[N];
  logic [63:0] rd_data[N];
  logic rd_err[N];
  logic rd_pop[N];
  logic wr_ready[N];
  logic wr_reserve[N];
  logic wr_push[N];
  logic [63:0] wr_data[N];
  logic flush[N];
  logic drained[N];
  logic active[N];
  logic wr_err[N];

  for (genvar n = 0; n < N; n++) begin : gen_unit
    nj_stream #(
        .Cfg(Cfg)
    ) u_strm (
        .clk_i           (clk),
        .rst_ni          (rst_n),
        .hart_idx_i      (3'd6),
        .scfg_valid_i    (scfg_valid[n]),
        .scfg_req_i      (scfg_req[n]),
        .scfg_ready_o    (scfg_ready[n]),
        .scfg_rsp_o      (scfg_rsp[n]),
        .tcdm_req_valid_o(own_req_valid[n]),
        .tcdm_req_o      (own_req[n]),
        .tcdm_gnt_i      (own_gnt[n]),
        .tcdm_rsp_i      (own_rsp[n]),
        .lend_req_valid_o(lend_req_valid[n]),
        .lend_req_o      (lend_req[n]),
        .lend_gnt_i      (lend_gnt[n]),
        .lend_rsp_i      (lend_rsp[n]),
        .lend_ok_i       (lend_ok[n]),
        .port_busy_o     (port_busy[n]),
        .rd_valid_o      (rd_valid[n]),
        .rd_data_o       (rd_data[n]),
        .rd_err_o        (rd_err[n]),
        .rd_pop_i        (rd_pop[n]),
        .wr_ready_o      (wr_ready[n]),
        .wr_reserve_i    (wr_reserve[n]),
        .wr_push_i       (wr_push[n]),
        .wr_data_i       (wr_data[n]),
        .flush_i         (flush[n]),
        .drained_o       (drained[n]),
        .active_o        (active[n]),
        .wr_err_o        (wr_err[n])
    );
  end

  // Port p: unit p's own requests and the index fetches of unit p - 1 (mod N).
  `include "nj_sidx_tb_ports.svh"

nj_sidx_tb_mem #(
      .Cfg  (Cfg),
      .Ports(N)
  ) u_mem (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(port_req_valid),
      .req_i      (port_req),
      .gnt_o      (port_gnt),
      .rsp_o      (port_rsp),
      .rsp_we_o   (port_rsp_we)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------------------
  // Reference and bench state
  // ---------------------------------------------------------------------------------------
  // Random draws of the configuration port driver and of the test sequence.
  nj_tb_rand_pkg::nj_tb_rand rng_cfg;
  nj_tb_rand_pkg::nj_tb_rand rng_test;

  `include "nj_sidx_tb_ref.svh"

  longint cyc = 0;
  longint last_gnt_cyc[N] = '{default: -10};
  string test_name;
  int unsigned seed;
  bit trace = 1'b0;

  function automatic void fail(string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cyc);
    $fatal(1, "%s", msg);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Monitors (rising edge: values before the edge)
  // ---------------------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      if (trace) trace_line();
      cyc <= cyc + 1;
      for (int p = 0; p < N; p++) begin
        if (port_req_valid[p] && port_gnt[p]) on_grant(p, port_req[p]);
        if (port_rsp_we[p]) u[p].wr_inflight--;
      end
      for (int n = 0; n < N; n++) begin
        if (wr_err[n]) u[n].wr_err_cnt++;
        // active_o (the core complex's clock enable) covers every state the ports show: data
        // at the head, a job or traffic, a presented request, writes not drained, and a
        // response due (granted one or two cycles ago, no flush since).
        if (!active[n] && (rd_valid[n] || port_busy[n] || own_req_valid[n] ||
                           lend_req_valid[n] || !drained[n] ||
                           (cyc - last_gnt_cyc[n] <= 2))) begin
          fail($sformatf(
               {
                 "unit %0d: active_o low with rd_valid %0d, port_busy %0d, ",
                 "requests %0d/%0d, drained %0d, last grant at %0d"
               },
               n,
               rd_valid[n],
               port_busy[n],
               own_req_valid[n],
               lend_req_valid[n],
               drained[n],
               last_gnt_cyc[n]
               ));
        end
        if ((own_req_valid[n] && own_gnt[n]) || (lend_req_valid[n] && lend_gnt[n])) begin
          last_gnt_cyc[n] = cyc;
        end
        if (flush[n]) last_gnt_cyc[n] = -10;
        // An index fetch granted in the previous cycle is in flight: drained_o is low.
        if (u[n].idx_gnt_cyc == cyc - 1 && drained[n] && u[n].check_drained) begin
          fail($sformatf("unit %0d: drained_o high with an index fetch in flight", n));
        end
        if (flush[n]) begin
          // Presented requests stay until granted; their responses are dropped by the unit.
          u[n].stale_own = own_req_valid[n] && !own_gnt[n];
          u[n].stale_own_req = own_req[n];
          u[n].stale_lend = lend_req_valid[n] && !lend_gnt[n];
          u[n].stale_lend_req = lend_req[n];
          model_flush(n);
        end
      end
    end else begin
      for (int n = 0; n < N; n++) last_gnt_cyc[n] = -10;
    end
  end

  function automatic void trace_line();
    for (int p = 0; p < N; p++) begin
      $write("%0d: p%0d req %0d gnt %0d a %h we %0d | ", cyc, p, port_req_valid[p], port_gnt[p],
             port_req[p].addr, port_req[p].we);
    end
    for (int n = 0; n < N; n++) begin
      $write("u%0d rdv %0d pop %0d err %0d lend %0d ok %0d busy %0d dr %0d | ", n, rd_valid[n],
             rd_pop[n], rd_err[n], lend_req_valid[n], lend_ok[n], port_busy[n], drained[n]);
    end
    $display("");
  endfunction

  // Unit that owns an address: index region n, scatter region n, or -1 (read data).
  function automatic int idx_region_of(logic [15:0] waddr);
    logic [31:0] off;
    off = {13'h0, waddr, 3'b000};
    if (off < RegionBytes * N) return int'(off / RegionBytes);
    return -1;
  endfunction

  function automatic void on_grant(int p, nj_tcdm_req_t r);
    int n;
    n = idx_region_of(r.addr);
    if (r.amo != TcdmAmoNone) fail("stream request with an AMO");
    if (r.hart != 3'd6) fail("stream request with a wrong hart index");
    if (n >= 0) begin
      on_idx_grant(n, p, r);
    end else begin
      on_data_grant(p, r);
    end
  endfunction

  function automatic void on_idx_grant(int n, int p, nj_tcdm_req_t r);
    idx_fetch_t f;
    bit lend;
    if (r.we) fail($sformatf("port %0d: write to unit %0d's index array", p, n));
    if (p == n) lend = 1'b0;
    else if (p == int'((n + 1) % N)) lend = 1'b1;
    else fail($sformatf("index fetch of unit %0d on port %0d", n, p));
    // A request presented at a flush is granted later (its response is dropped).
    if (!lend && u[n].stale_own && r == u[n].stale_own_req) begin
      u[n].stale_own = 1'b0;
      u[n].stale_grants++;
      return;
    end
    if (lend && u[n].stale_lend && r == u[n].stale_lend_req) begin
      u[n].stale_lend = 1'b0;
      u[n].stale_grants++;
      return;
    end
    if (u[n].port_expect == PortOwn && lend) begin
      fail($sformatf("unit %0d: index fetch on the partner's port while the partner is busy", n));
    end
    if (u[n].port_expect == PortPartner && !lend) begin
      fail($sformatf("unit %0d: index fetch on its own port while the partner is free", n));
    end
    if (u[n].exp_idx.size() == 0) begin
      fail($sformatf("unit %0d: unexpected index fetch of word %h", n, r.addr));
    end
    f = u[n].exp_idx.pop_front();
    if (r.addr !== f.waddr) begin
      fail($sformatf(
           "unit %0d job %0d: index fetch of word %h, expected %h", n, f.job, r.addr, f.waddr));
    end
    if (lend) u[n].idx_lend++;
    else u[n].idx_own++;
    u[n].idx_gnt_cyc = cyc;
  endfunction

  function automatic void on_data_grant(int p, nj_tcdm_req_t r);
    exp_acc_t e;
    if (u[p].stale_own && r == u[p].stale_own_req) begin
      u[p].stale_own = 1'b0;
      u[p].stale_grants++;
      if (r.we) u[p].wr_inflight++;
      return;
    end
    if (u[p].exp_acc.size() == 0) begin
      fail($sformatf("port %0d: unexpected data request addr %h we %0d", p, r.addr, r.we));
    end
    e = u[p].exp_acc.pop_front();
    if (r.addr !== e.waddr || r.we !== e.we) begin
      fail($sformatf(
           "unit %0d job %0d element %0d: request addr %h we %0d, expected %h we %0d",
           p,
           e.job,
           e.k,
           r.addr,
           r.we,
           e.waddr,
           e.we
           ));
    end
    u[p].data_grants++;
    if (e.we) check_write(p, e, r);
  endfunction

  function automatic void check_write(int n, exp_acc_t e, nj_tcdm_req_t r);
    wpush_t w;
    logic [7:0] be_exp;
    // Pushed elements of a write job that are not written (error elements, elements after
    // a configuration error) leave the push queue first.
    while (u[n].wpush.size() != 0 && (u[n].wpush[0].job != e.job || u[n].wpush[0].k < e.k)) begin
      void'(u[n].wpush.pop_front());
    end
    if (u[n].wpush.size() == 0) fail($sformatf("unit %0d: write before its element was pushed", n));
    w = u[n].wpush.pop_front();
    if (w.k != e.k) begin
      fail($sformatf("unit %0d: write of element %0d carries the push of element %0d", n, e.k, w.k
           ));
    end
    be_exp = (Flen == 32) ? (e.half ? 8'hf0 : 8'h0f) : 8'hff;
    if (r.be !== be_exp)
      fail($sformatf("unit %0d: write byte enables %h, expected %h", n, r.be, be_exp));
    if (Flen == 32) begin
      if ((e.half ? r.wdata[63:32] : r.wdata[31:0]) !== w.data[31:0]) begin
        fail($sformatf(
             "unit %0d element %0d: write data %h, expected %h", n, e.k, r.wdata, w.data[31:0]));
      end
    end else if (r.wdata !== w.data) begin
      fail($sformatf("unit %0d element %0d: write data %h, expected %h", n, e.k, r.wdata, w.data));
    end
    u[n].wr_inflight++;
    u[n].writes++;
  endfunction

  // ---------------------------------------------------------------------------------------
  // FP subsystem side of every unit (falling edge)
  // ---------------------------------------------------------------------------------------
  `include "nj_sidx_tb_fp.svh"

  // ---------------------------------------------------------------------------------------
  // Configuration port (the core): one process performs the accesses, one at a time, in
  // the order the tests ask for them (so the access sequence exists once, not inlined at
  // every call site); tests queue an access and wait for its completion.
  // ---------------------------------------------------------------------------------------
  typedef struct {
    int          n;
    bit          write;
    int          idx;
    logic [31:0] wdata;
    bit          is_launch;
    job_t        job;
  } cfg_op_t;

  cfg_op_t cfg_q[$];
  int cfg_issued = 0;
  int cfg_done = 0;
  logic [31:0] cfg_rdata;
  int launched_id;

  initial begin
    cfg_op_t op;
    int waited;
    rng_cfg = new("tb_stream_indirect.cfg");
    forever begin
      wait (cfg_q.size() != 0);
      op = cfg_q.pop_front();
      @(negedge clk);
      #1;
      scfg_valid[op.n] = 1'b1;
      scfg_req[op.n].write = op.write;
      scfg_req[op.n].stream = 2'(rng_cfg.urange(3));  // ignored by the unit
      scfg_req[op.n].reg_idx = 5'(op.idx);
      scfg_req[op.n].wdata = op.wdata;
      waited = 0;
      while (!scfg_ready[op.n]) begin
        @(negedge clk);
        #1;
        if (++waited > 50000)
          fail($sformatf("unit %0d: configuration access never accepted", op.n));
      end
      if (op.is_launch) launched_id = model_launch(op.n, op.job);
      @(negedge clk);
      scfg_valid[op.n] = 1'b0;
      cfg_rdata = '0;
      if (!op.write) begin
        if (!scfg_rsp[op.n].valid) fail("no read data one cycle after an accepted read");
        cfg_rdata = scfg_rsp[op.n].rdata;
      end
      cfg_done++;
    end
  end

  // Queues one access and returns at the falling edge after it completed.
  task automatic scfg_access(int n, bit write, int idx, logic [31:0] wdata, bit is_launch,
                             job_t job, output logic [31:0] rdata);
    int ticket;
    ticket = ++cfg_issued;
    cfg_q.push_back('{n: n, write: write, idx: idx, wdata: wdata, is_launch: is_launch,
                    job: job});
    wait (cfg_done == ticket);
    rdata = cfg_rdata;
  endtask

  job_t no_job;

  task automatic scfg_write(int n, int idx, logic [31:0] wdata);
    logic [31:0] dummy;
    scfg_access(n, 1'b1, idx, wdata, 1'b0, no_job, dummy);
  endtask

  task automatic scfg_read(int n, int idx, output logic [31:0] rdata);
    scfg_access(n, 1'b0, idx, '0, 1'b0, no_job, rdata);
  endtask

  // Writes the job's registers and the launch register of unit n; returns the job number.
  task automatic launch(int n, job_t j, output int id);
    int regs[$];
    logic [31:0] vals[$];
    logic [31:0] dummy;
    regs.push_back(RegRepeat);
    vals.push_back({24'(rng_test.urandom()), 8'(j.rep)});
    for (int d = 0; d < Dims; d++) begin
      if (d < j.dims) begin
        regs.push_back(RegBound + d);
        vals.push_back(j.bound[d]);
        regs.push_back(RegStride + d);
        vals.push_back(j.stride[d]);
      end
    end
    regs.push_back(RegIdxCfg);
    vals.push_back(j.idx_cfg);
    regs.push_back(RegDataBase);
    vals.push_back(j.data_base);
    regs.push_back((j.write ? RegWptr : RegRptr) + j.dims - 1);
    vals.push_back(j.base);
    for (int i = 0; i < regs.size(); i++) begin
      scfg_access(n, 1'b1, regs[i], vals[i], i == regs.size() - 1, j, dummy);
    end
    id = launched_id;
  endtask

  task automatic do_flush(int n);
    u[n].hold = 1'b1;
    @(negedge clk);
    flush[n] = 1'b1;
    @(negedge clk);
    flush[n] = 1'b0;
    u[n].hold = 1'b0;
  endtask

  task automatic idle(int c);
    repeat (c) @(negedge clk);
  endtask

  // Waits until the bench has consumed and produced everything of unit n and the unit
  // reports neither BUSY nor SHADOW; returns the final status.
  task automatic wait_done(int n, output logic [31:0] st, input int limit = 400000);
    int c;
    c = 0;
    while (!u[n].empty()) begin
      @(negedge clk);
      if (++c > limit) begin
        fail($sformatf(
             {
               "unit %0d: jobs did not complete: %0d work, %0d accesses, %0d index words, ",
               "%0d elements left"
             },
             n,
             u[n].work.size(),
             u[n].exp_acc.size(),
             u[n].exp_idx.size(),
             u[n].exp_pop.size()
             ));
      end
    end
    do begin
      scfg_read(n, RegStatus, st);
      if (++c > limit) fail($sformatf("unit %0d: BUSY never cleared", n));
    end while (st[StBusy] || st[StShadow]);
  endtask

  task automatic wait_all(input int limit = 400000);
    logic [31:0] st;
    for (int n = 0; n < N; n++) wait_done(n, st, limit);
  endtask

  // ---------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------
  `include "nj_sidx_tb_tests.svh"

  initial begin
    no_job = '{default: '0};
    for (int n = 0; n < N; n++) begin
      scfg_valid[n] = 1'b0;
      scfg_req[n] = '0;
      flush[n] = 1'b0;
      u[n] = new();
    end
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($test$plusargs("trace")) trace = 1'b1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    rng_test = new("tb_stream_indirect.test");
    u_mem.fill(seed);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    idle(2);
    run_test(test_name);
    final_checks();
    $display("%0d cycles", cyc);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    longint limit;
    if (!$value$plusargs("timeout=%d", limit)) limit = 4000000;
    #(limit * 10);
    fail("timeout");
  end

endmodule
