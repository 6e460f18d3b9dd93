// tb_stream: unit bench of nj_stream (one stream unit) on a TCDM memory model.
//
// Expected request sequences come from the bench's own affine model of the stream chapter
// (element address base + sum(i[d] * stride[d]), dimension 0 innermost, address check
// before each request); read elements are checked against the memory model's word at the
// grant of their request, repeated repeat + 1 times; write requests against the values the
// bench pushed. The bench plays the FP subsystem's side: pops, reservations and pushes with
// random gaps, and flushes. Every input is driven at the falling edge from the unit's
// registered outputs; handshakes and the model are sampled at the rising edge. The test
// sequence, the FP subsystem side and the memory model draw from generators of their own
// (nj_tb_rand_pkg), seeded from +seed= and their names.
// Tests (+test=): dims, shadow, errors, status, random, reset, perf (one file each).
`ifndef NJ_CFG_SEL
`define NJ_CFG_SEL 0
`endif
module tb_stream;
  import nj_pkg::*;

  localparam nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::cfg_select(`NJ_CFG_SEL);
  localparam int unsigned Dims = Cfg.StreamDims;
  localparam int unsigned Flen = Cfg.Flen;
  localparam int unsigned ElemBytes = Flen / 8;
  localparam logic [31:0] TcdmBase = Cfg.ClusterBase;
  localparam logic [31:0] TcdmBytes = Cfg.TcdmBytes;
  localparam int unsigned Depth = Cfg.StreamFifoDepth;

  // Status bits (stream chapter).
  localparam int unsigned StBusy = 0;
  localparam int unsigned StShadow = 1;
  localparam int unsigned StDone = 2;
  localparam int unsigned StError = 3;

  localparam int unsigned RegStatus = 0;
  localparam int unsigned RegRepeat = 1;
  localparam int unsigned RegBound = 2;
  localparam int unsigned RegStride = 6;
  localparam int unsigned RegRptr = 24;
  localparam int unsigned RegWptr = 28;

  // Random draws of the test sequence and of the FP subsystem side.
  nj_tb_rand_pkg::nj_tb_rand rng_test;
  nj_tb_rand_pkg::nj_tb_rand rng_cons;

  // ---------------------------------------------------------------------------------------
  // Bench types
  // ---------------------------------------------------------------------------------------
  typedef struct {
    bit          write;
    int          dims;
    logic [31:0] base;
    int          rep;
    logic [31:0] bound[4];
    logic [31:0] stride[4];
  } job_cfg_t;

  typedef struct {
    logic [31:0] baddr;
    bit          we;
    bit          bad;  // configuration error marker: no request, read jobs get an err entry
    int          job;
    int          idx;
    int          rep;
  } exp_req_t;

  typedef struct {
    logic [63:0] data;
    bit          err;
    int          job;
  } exp_pop_t;

  typedef struct {
    int          job;
    int          idx;
    logic [63:0] data;
  } wpush_t;

  typedef struct {
    bit write;
    int count;
    int job;
  } work_t;

  typedef struct {
    int job;
    int idx;
    longint due;
  } push_pend_t;

  // ---------------------------------------------------------------------------------------
  // DUT and memory model
  // ---------------------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic scfg_valid;
  nj_scfg_req_t scfg_req;
  logic scfg_ready;
  nj_scfg_rsp_t scfg_rsp;
  logic tcdm_req_valid;
  nj_tcdm_req_t tcdm_req;
  logic tcdm_gnt;
  nj_tcdm_rsp_t tcdm_rsp;
  logic rsp_we;
  logic rd_valid;
  logic [63:0] rd_data;
  logic rd_err;
  logic rd_pop;
  logic wr_ready;
  logic wr_reserve;
  logic wr_push;
  logic [63:0] wr_data;
  logic flush;
  logic drained;
  logic active;
  logic wr_err;
  logic lend_req_valid;
  nj_pkg::nj_tcdm_req_t lend_req;
  logic port_busy;

  // The unit runs without a partner: index fetches (indirect jobs) use its own port.
  nj_stream #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .hart_idx_i      (3'd5),
      .scfg_valid_i    (scfg_valid),
      .scfg_req_i      (scfg_req),
      .scfg_ready_o    (scfg_ready),
      .scfg_rsp_o      (scfg_rsp),
      .tcdm_req_valid_o(tcdm_req_valid),
      .tcdm_req_o      (tcdm_req),
      .tcdm_gnt_i      (tcdm_gnt),
      .tcdm_rsp_i      (tcdm_rsp),
      .lend_req_valid_o(lend_req_valid),
      .lend_req_o      (lend_req),
      .lend_gnt_i      (1'b0),
      .lend_rsp_i      ('0),
      .lend_ok_i       (1'b0),
      .port_busy_o     (port_busy),
      .rd_valid_o      (rd_valid),
      .rd_data_o       (rd_data),
      .rd_err_o        (rd_err),
      .rd_pop_i        (rd_pop),
      .wr_ready_o      (wr_ready),
      .wr_reserve_i    (wr_reserve),
      .wr_push_i       (wr_push),
      .wr_data_i       (wr_data),
      .flush_i         (flush),
      .drained_o       (drained),
      .active_o        (active),
      .wr_err_o        (wr_err)
  );

  nj_stream_tb_mem #(
      .Cfg(Cfg)
  ) u_mem (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(tcdm_req_valid),
      .req_i      (tcdm_req),
      .gnt_o      (tcdm_gnt),
      .rsp_o      (tcdm_rsp),
      .rsp_we_o   (rsp_we)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------------------
  exp_req_t exp_req_q[$];
  exp_pop_t exp_pop_q[$];
  wpush_t wpush_q[$];
  work_t work_q[$];
  push_pend_t push_pend_q[$];
  int discard_from[int];  // write job -> first element index that is discarded
  int job_elems[int];  // job -> number of elements it accesses
  logic [63:0] popped_log[$];
  longint cyc = 0;
  int next_job = 0;
  int pop_pct = 100;
  int pop_limit = 32'h7fff_ffff;
  int reserve_pct = 100;
  int push_delay_max = 5;
  int push_delay_min = 1;
  bit cons_hold = 1'b0;
  bit auto_flush = 1'b0;
  bit flush_req = 1'b0;
  bit flush_auto_q = 1'b0;
  bit flushed_since_launch = 1'b0;
  int err_pops = 0;
  int exp_wr_err = 0;
  int wr_err_cnt = 0;
  int wr_inflight = 0;
  int wr_pending = 0;
  int wr_pending_prev = 0;
  int drained_low_idle = 0;
  int grant_log_cnt = 0;
  int grant_mark = -1;
  bit stale_valid = 1'b0;
  nj_tcdm_req_t stale_req;
  int stale_grants = 0;
  int drained_lag_max = 0;
  int push_idx[int];
  longint first_pop_cyc = -1;
  longint last_pop_cyc = -1;
  int pops_total = 0;
  longint last_grant_cyc = 0;
  bit check_drained = 1'b1;
  int drained_lag = 3;
  longint first_grant_cyc = 0;
  string test_name;
  bit trace = 1'b0;
  int unsigned seed;

  function automatic void fail(string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cyc);
    $fatal(1, "%s", msg);
  endfunction

  function automatic bit addr_bad(logic [31:0] a);
    return (a < TcdmBase) || (a >= TcdmBase + TcdmBytes) || ((a % ElemBytes) != 0);
  endfunction

  // Element byte addresses of a job: the affine model of the stream chapter. Stops at the
  // first element whose address fails the check and returns it with bad set.
  function automatic int expand(job_cfg_t j, ref logic [31:0] addrs[$], output bit bad);
    int cnt[4];
    logic [31:0] a;
    int total;
    bad = 1'b0;
    total = 1;
    for (int d = 0; d < j.dims; d++) total *= int'(j.bound[d]) + 1;
    for (int d = 0; d < 4; d++) cnt[d] = 0;
    for (int e = 0; e < total; e++) begin
      a = j.base;
      for (int d = 0; d < j.dims; d++) a = a + 32'(cnt[d]) * j.stride[d];
      if (addr_bad(a)) begin
        bad = 1'b1;
        addrs.push_back(a);
        return e;
      end
      addrs.push_back(a);
      for (int d = 0; d < j.dims; d++) begin
        if (cnt[d] < int'(j.bound[d])) begin
          cnt[d]++;
          break;
        end
        cnt[d] = 0;
      end
    end
    return total;
  endfunction

  function automatic void drain_markers();
    while (exp_req_q.size() != 0 && exp_req_q[0].bad) begin
      exp_req_t m;
      m = exp_req_q.pop_front();
      if (!m.we) exp_pop_q.push_back('{data: '0, err: 1'b1, job: m.job});
    end
  endfunction

  // Called when the launch write is accepted (before the rising edge that takes it).
  function automatic int model_launch(job_cfg_t j);
    logic [31:0] addrs[$];
    bit bad;
    int n;
    int id;
    id = next_job++;
    flushed_since_launch = 1'b0;
    n = expand(j, addrs, bad);
    job_elems[id] = n;
    for (int e = 0; e < n; e++) begin
      exp_req_q.push_back('{baddr: addrs[e], we: j.write, bad: 1'b0, job: id, idx: e,
                          rep: j.rep});
    end
    if (bad) begin
      exp_req_q.push_back('{baddr: addrs[n], we: j.write, bad: 1'b1, job: id, idx: n,
                          rep: j.rep});
    end
    if (j.write) begin
      int total;
      total = 1;
      for (int d = 0; d < j.dims; d++) total *= int'(j.bound[d]) + 1;
      discard_from[id] = bad ? n : total;
      push_idx[id] = 0;
      work_q.push_back('{write: 1'b1, count: total, job: id});
    end else begin
      work_q.push_back('{write: 1'b0, count: n * (j.rep + 1) + (bad ? 1 : 0), job: id});
    end
    drain_markers();
    return id;
  endfunction

  function automatic void model_flush();
    exp_req_q.delete();
    exp_pop_q.delete();
    wpush_q.delete();
    work_q.delete();
    push_pend_q.delete();
    wr_pending = wr_inflight;
    flushed_since_launch = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Monitors (rising edge: values before the edge)
  // ---------------------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      cyc <= cyc + 1;
      if (tcdm_req_valid && tcdm_gnt) on_grant();
      if (tcdm_rsp.valid && rsp_we) wr_inflight--;
      if (tcdm_rsp.valid && rsp_we) wr_pending--;
      if (wr_err) wr_err_cnt++;
      if (flush) begin
        // The request register cannot be withdrawn (a TCDM request stays until granted):
        // a request presented and not granted at the flush is granted later, its response
        // dropped by the unit.
        stale_valid = tcdm_req_valid && !tcdm_gnt;
        stale_req = tcdm_req;
        model_flush();
      end
      if (check_drained) begin
        if (drained && wr_pending_prev > 0 && wr_pending > 0) begin
          fail($sformatf("drained_o high with %0d writes reserved or outstanding", wr_pending));
        end
        if (wr_pending == 0 && !drained) drained_low_idle++;
        else drained_low_idle = 0;
        if (drained_low_idle > drained_lag_max) drained_lag_max = drained_low_idle;
        if (drained_low_idle > drained_lag)
          fail("drained_o low with no write reserved or outstanding");
      end
      wr_pending_prev = wr_pending;
      if (trace) begin
        $write("%0d: req %0d gnt %0d a %h we %0d | rsp %0d we %0d | rdv %0d pop %0d | ", cyc,
               tcdm_req_valid, tcdm_gnt, tcdm_req.addr, tcdm_req.we, tcdm_rsp.valid, rsp_we,
               rd_valid, rd_pop);
        $display(
            "wrdy %0d res %0d push %0d | drained %0d pend %0d infl %0d | flush %0d scfg %0d/%0d",
            wr_ready, wr_reserve, wr_push, drained, wr_pending, wr_inflight, flush, scfg_valid,
            scfg_ready);
      end
    end
  end

  function automatic void on_grant();
    exp_req_t e;
    logic [63:0] word;
    logic [63:0] elem;
    bit err;
    if (stale_valid) begin
      stale_valid = 1'b0;
      if (tcdm_req !== stale_req) fail("request after a flush differs from the one presented");
      if (tcdm_req.we) wr_inflight++;
      if (tcdm_req.we) wr_pending++;
      stale_grants++;
      return;
    end
    grant_log_cnt++;
    last_grant_cyc = cyc;
    if (grant_mark == grant_log_cnt) first_grant_cyc = cyc;
    if (exp_req_q.size() == 0) begin
      fail($sformatf("unexpected TCDM request addr %h we %0d", tcdm_req.addr, tcdm_req.we));
    end
    e = exp_req_q.pop_front();
    if (tcdm_req.addr !== e.baddr[18:3] || tcdm_req.we !== e.we) begin
      fail($sformatf(
           "job %0d element %0d: request addr %h we %0d, expected addr %h we %0d",
           e.job,
           e.idx,
           tcdm_req.addr,
           tcdm_req.we,
           e.baddr[18:3],
           e.we
           ));
    end
    if (tcdm_req.amo != TcdmAmoNone) fail("stream request with an AMO");
    if (tcdm_req.hart != 3'd5) fail("stream request with a wrong hart index");
    word = u_mem.mem[tcdm_req.addr];
    err = u_mem.err_word[tcdm_req.addr];
    if (Flen == 32) elem = e.baddr[2] ? {32'h0, word[63:32]} : {32'h0, word[31:0]};
    else elem = word;
    if (!e.we) begin
      for (int r = 0; r <= e.rep; r++) exp_pop_q.push_back('{data: elem, err: err, job: e.job});
    end else begin
      wpush_t w;
      logic [7:0] be_exp;
      while (wpush_q.size() != 0 && wpush_q[0].idx >= discard_from[wpush_q[0].job]) begin
        void'(wpush_q.pop_front());
      end
      if (wpush_q.size() == 0) fail("write request before its element was pushed");
      w = wpush_q.pop_front();
      if (w.job != e.job || w.idx != e.idx) begin
        fail($sformatf(
             "write of job %0d element %0d carries the push of job %0d element %0d",
             e.job,
             e.idx,
             w.job,
             w.idx
             ));
      end
      be_exp = (Flen == 32) ? (e.baddr[2] ? 8'hf0 : 8'h0f) : 8'hff;
      if (tcdm_req.be !== be_exp) begin
        fail($sformatf("write byte enables %h, expected %h", tcdm_req.be, be_exp));
      end
      if (Flen == 32) begin
        if ((e.baddr[2] ? tcdm_req.wdata[63:32] : tcdm_req.wdata[31:0]) !== w.data[31:0]) begin
          fail($sformatf("write data %h, expected %h", tcdm_req.wdata, w.data[31:0]));
        end
      end else if (tcdm_req.wdata !== w.data) begin
        fail($sformatf(
             "job %0d element %0d: write data %h, expected %h", e.job, e.idx, tcdm_req.wdata, w.data
             ));
      end
      if (err) exp_wr_err++;
      wr_inflight++;
    end
    drain_markers();
  endfunction

  // ---------------------------------------------------------------------------------------
  // FP subsystem side: pops, reservations, pushes (falling edge)
  // ---------------------------------------------------------------------------------------
  initial begin
    rng_cons = new("tb_stream.consumer");
    rd_pop = 1'b0;
    wr_reserve = 1'b0;
    wr_push = 1'b0;
    wr_data = '0;
    forever begin
      @(negedge clk);
      rd_pop = 1'b0;
      wr_reserve = 1'b0;
      wr_push = 1'b0;
      if (rst_n && !cons_hold && !flush_req && !flush) consumer_step();
    end
  end

  // The bench's own flush after an erroneous element (random test): never in a cycle where
  // a configuration access is accepted.
  initial begin
    forever begin
      @(negedge clk);
      #2;
      if (flush_auto_q) begin
        flush = 1'b0;
        flush_auto_q = 1'b0;
      end else if (flush_req && !(scfg_valid && scfg_ready)) begin
        flush = 1'b1;
        flush_req = 1'b0;
        flush_auto_q = 1'b1;
      end
    end
  end

  task automatic consumer_step();
    // Push the oldest reserved slot whose write-back time has come.
    if (push_pend_q.size() != 0 && push_pend_q[0].due <= cyc) begin
      push_pend_t p;
      logic [63:0] v;
      p = push_pend_q.pop_front();
      v = rng_cons.next64();
      wr_push = 1'b1;
      wr_data = v;
      if (p.idx >= discard_from[p.job]) wr_pending--;
      else wpush_q.push_back('{job: p.job, idx: p.idx, data: v});
    end
    if (work_q.size() == 0) return;
    if (!work_q[0].write) begin
      if (rd_valid && pops_total < pop_limit && (rng_cons.urange(99) < pop_pct)) begin
        exp_pop_t e;
        rd_pop = 1'b1;
        if (exp_pop_q.size() == 0) fail("read element available that was never requested");
        e = exp_pop_q.pop_front();
        if (e.job != work_q[0].job) fail("read element of another job");
        if (rd_err !== e.err) begin
          fail($sformatf("job %0d: element err %0d, expected %0d", e.job, rd_err, e.err));
        end
        if (!e.err && rd_data[Flen-1:0] !== e.data[Flen-1:0]) begin
          fail($sformatf("job %0d: element %h, expected %h", e.job, rd_data, e.data));
        end
        popped_log.push_back(rd_data);
        pops_total++;
        if (first_pop_cyc < 0) first_pop_cyc = cyc;
        last_pop_cyc = cyc;
        work_q[0].count--;
        if (e.err) begin
          err_pops++;
          // the FP subsystem aborts: the test flushes, or the bench does at once
          if (auto_flush) flush_req = 1'b1;
          else cons_hold = 1'b1;
        end
        if (work_q[0].count == 0) void'(work_q.pop_front());
      end
    end else begin
      if (wr_ready && (rng_cons.urange(99) < reserve_pct)) begin
        int id;
        id = work_q[0].job;
        wr_reserve = 1'b1;
        wr_pending++;
        push_pend_q.push_back('{job: id, idx: push_idx[id],
                              due:
                              cyc
                              + longint'(
                              push_delay_min
                              ) + longint'(
                              rng_cons.urange(push_delay_max - push_delay_min)
                              )
                              });
        push_idx[id]++;
        work_q[0].count--;
        if (work_q[0].count == 0) void'(work_q.pop_front());
        // A slot reserved in this cycle may be pushed in the same cycle.
        if (!wr_push && push_pend_q[0].due <= cyc) begin
          push_pend_t p;
          logic [63:0] v;
          p = push_pend_q.pop_front();
          v = rng_cons.next64();
          wr_push = 1'b1;
          wr_data = v;
          if (p.idx >= discard_from[p.job]) wr_pending--;
          else wpush_q.push_back('{job: p.job, idx: p.idx, data: v});
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Configuration port (called and returning at a falling edge)
  // ---------------------------------------------------------------------------------------
  job_cfg_t pending_launch;
  bit pending_launch_valid = 1'b0;
  int launched_id;
  int scfg_wait;
  int scfg_wait_total = 0;

  task automatic scfg_access(bit write, int idx, logic [31:0] wdata, output logic [31:0] rdata);
    // Driven one time unit after the falling edge; the bench's own flush (two units after
    // it) waits for a cycle without an accepted access.
    #1;
    scfg_valid = 1'b1;
    scfg_req.write = write;
    scfg_req.stream = 2'(rng_test.urange(3));  // ignored by the unit
    scfg_req.reg_idx = 5'(idx);
    scfg_req.wdata = wdata;
    scfg_wait = 0;
    while (!scfg_ready) begin
      @(negedge clk);
      #1;
      scfg_wait++;
      scfg_wait_total++;
      if (scfg_wait > 20000) fail("configuration access never accepted");
    end
    if (pending_launch_valid) begin
      launched_id = model_launch(pending_launch);
      pending_launch_valid = 1'b0;
    end
    @(negedge clk);
    scfg_valid = 1'b0;
    rdata = '0;
    if (!write) begin
      if (!scfg_rsp.valid) fail("no read data one cycle after an accepted read");
      rdata = scfg_rsp.rdata;
    end else if (scfg_rsp.valid) begin
      fail("read data valid after a write");
    end
  endtask

  task automatic scfg_write(int idx, logic [31:0] wdata);
    logic [31:0] dummy;
    scfg_access(1'b1, idx, wdata, dummy);
  endtask

  task automatic scfg_read(int idx, output logic [31:0] rdata);
    scfg_access(1'b0, idx, '0, rdata);
  endtask

  // Writes the job's registers (and random values into the dimensions it does not use),
  // then the launch register. Returns the job number.
  task automatic launch(job_cfg_t j, output int id, input bit garbage = 1'b1);
    scfg_write(RegRepeat, {24'(rng_test.urandom()), 8'(j.rep)});
    for (int d = 0; d < Dims; d++) begin
      if (d < j.dims) begin
        scfg_write(RegBound + d, j.bound[d]);
        scfg_write(RegStride + d, j.stride[d]);
      end else if (garbage) begin
        scfg_write(RegBound + d, rng_test.urandom());
        scfg_write(RegStride + d, rng_test.urandom());
      end
    end
    pending_launch = j;
    pending_launch_valid = 1'b1;
    scfg_write((j.write ? RegWptr : RegRptr) + j.dims - 1, j.base);
    id = launched_id;
  endtask

  task automatic do_flush();
    cons_hold = 1'b1;
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    cons_hold = 1'b0;
  endtask

  task automatic idle(int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic bit model_empty();
    return work_q.size() == 0 && exp_req_q.size() == 0 && exp_pop_q.size() == 0 &&
        push_pend_q.size() == 0 && wr_inflight == 0;
  endfunction

  // Waits until the bench has consumed and produced everything and the unit reports
  // neither BUSY nor SHADOW; returns the final status.
  task automatic wait_done(output logic [31:0] st, input int limit = 200000);
    int n;
    n = 0;
    while (!model_empty()) begin
      @(negedge clk);
      if (++n > limit) begin
        fail($sformatf(
             "jobs did not complete: %0d work, %0d requests, %0d elements left",
             work_q.size(),
             exp_req_q.size(),
             exp_pop_q.size()
             ));
      end
    end
    do begin
      scfg_read(RegStatus, st);
      if (++n > limit) fail("BUSY never cleared");
    end while (st[StBusy] || st[StShadow]);
  endtask

  // Random job whose elements all lie inside the TCDM.
  function automatic job_cfg_t rand_job(int dims, bit write, int max_elems = 48);
    job_cfg_t j;
    int total;
    longint lo;
    longint hi;
    longint span;
    j.write = write;
    j.dims = dims;
    j.rep = (rng_test.urange(3) == 0) ? int'(rng_test.urange(3)) : 0;
    do begin
      total = 1;
      for (int d = 0; d < 4; d++) begin
        j.bound[d] = (d < dims) ? 32'(rng_test.urange(dims == 1 ? 15 : (dims == 2 ? 6 : 3))) : '0;
        total *= (d < dims) ? int'(j.bound[d]) + 1 : 1;
      end
    end while (total > max_elems);
    lo = 0;
    hi = 0;
    for (int d = 0; d < 4; d++) begin
      int k;
      k = rng_test.urange(6);
      case (k)
        0: j.stride[d] = 32'(ElemBytes);
        1: j.stride[d] = -32'(ElemBytes);
        2: j.stride[d] = '0;
        default: j.stride[d] = 32'((rng_test.urange(64) - 32) * int'(ElemBytes));
      endcase
      if (d < dims) begin
        span = longint'(signed'(j.stride[d])) * longint'(j.bound[d]);
        if (span < 0) lo += span;
        else hi += span;
      end
    end
    // base so that base + lo >= TcdmBase and base + hi < TcdmBase + TcdmBytes
    j.base = TcdmBase + 32'(-lo) +
        32'(rng_test.urange(int'((TcdmBytes - 32'(hi - lo)) / ElemBytes) - 1) * ElemBytes);
    return j;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------
  `include "nj_stream_tb_test_dims.svh"
  `include "nj_stream_tb_test_shadow.svh"
  `include "nj_stream_tb_test_errors.svh"
  `include "nj_stream_tb_test_status.svh"
  `include "nj_stream_tb_test_random.svh"
  `include "nj_stream_tb_test_reset.svh"
  `include "nj_stream_tb_test_perf.svh"
  `include "nj_stream_tb_test_same_cycle.svh"

  initial begin
    int cycles_limit;
    scfg_valid = 1'b0;
    scfg_req = '0;
    flush = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($test$plusargs("trace")) trace = 1'b1;
    if (!$value$plusargs("drained_lag=%d", drained_lag)) drained_lag = 3;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    rng_test = new("tb_stream.test");
    u_mem.fill(seed);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    idle(2);
    case (test_name)
      "dims": test_dims();
      "shadow": test_shadow();
      "errors": test_errors();
      "status": test_status();
      "random": test_random();
      "reset": test_reset();
      "perf": test_perf();
      "same_cycle": test_same_cycle();
      default: fail({"unknown test ", test_name});
    endcase
    if (wr_err_cnt != exp_wr_err) begin
      fail($sformatf("%0d wr_err_o pulses, expected %0d", wr_err_cnt, exp_wr_err));
    end
    $display("%0d requests checked, %0d elements popped, %0d requests granted after a flush",
             grant_log_cnt, pops_total, stale_grants);
    $display("longest drained_o low with nothing reserved or outstanding: %0d cycles",
             drained_lag_max);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    longint limit;
    if (!$value$plusargs("timeout=%d", limit)) limit = 2000000;
    #(limit * 10);
    fail("timeout");
  end

endmodule
