// tb_fpss: unit bench of nj_fpss (FP subsystem with nj_fpu inside, FPU on a gated leaf
// clock enabled by fpu_clk_en_o), driven on its offload interface as the core drives it.
//
// The program and every expected value come from gen.py (an instruction-level model of the
// RISC-V F/D extensions and of the FP subsystem and custom instruction chapters, arithmetic
// by softfloatpy, all rounding modes): offloads with credits and random gaps, expected sync
// responses in order (random sync_ready backpressure), expected FP register writes in order
// per register (from the FP write trace), read stream elements served by per-stream FIFO
// models (valid held until popped, random presentation delays, err on chosen elements,
// discarded by strm_flush_o), expected write stream pushes (slots reserved, drained after
// random delays), the TCDM data port served by a memory model with random grants, the final
// TCDM words, the number and order of caq_pop_o pulses and, where the program lists them,
// the words of the issue trace in order. Inputs are driven at the falling
// edge; monitors sample at the rising edge. PERF lines: FPU operations per cycle (checked
// against +min_fpu_rate) and the FP load-to-use latency (checked against +max_load_use).
// The offload sequence, the stream models and the memory model draw from generators of
// their own (nj_tb_rand_pkg), so the figures depend on +seed= only, not on the build.
`ifndef NJ_CFG_SEL
`define NJ_CFG_SEL 0
`endif
module tb_fpss;
  import nj_pkg::*;

  localparam nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::cfg_select(`NJ_CFG_SEL);
  localparam int unsigned NumStreams = Cfg.NumStreams;
  localparam int unsigned Flen = Cfg.Flen;
  localparam int unsigned Depth = Cfg.StreamFifoDepth;

  typedef enum int {
    ItemOffload,
    ItemGap,
    ItemQuiet,
    ItemDbg,
    ItemBusErr,
    ItemRelease,
    ItemReset
  } item_kind_e;

  typedef struct {
    item_kind_e kind;
    logic [31:0] instr;
    logic [31:0] op_a;
    bit int_result;
    int n;
    int line;
  } item_t;

  typedef struct {
    logic [4:0] rd;
    logic [31:0] data;
    bit discard;
    int seg;
  } exp_sync_t;

  typedef struct {
    logic [63:0] data;
    int seg;
  } exp_val_t;

  typedef struct {
    int phase;
    logic [63:0] data;
    bit err;
    bit hold;
  } relem_t;

  typedef struct {
    int word;
    logic [63:0] data;
  } exp_mem_t;

  logic clk;
  logic rst_n;
  logic clk_fpu;
  logic fpu_clk_en;
  logic offload_valid;
  nj_offload_req_t offload_req;
  logic offload_credit;
  logic sync_valid;
  nj_sync_rsp_t sync_rsp;
  logic sync_ready;
  logic fpss_idle;
  logic streams_drained;
  logic caq_pop;
  logic bus_err;
  logic dbg_abort;
  logic tcdm_req_valid;
  nj_tcdm_req_t tcdm_req;
  logic tcdm_gnt;
  nj_tcdm_rsp_t tcdm_rsp;
  logic tcdm_rsp_we;
  logic [NumStreams-1:0] strm_rd_valid;
  logic [NumStreams-1:0][63:0] strm_rd_data;
  logic [NumStreams-1:0] strm_rd_err;
  logic [NumStreams-1:0] strm_rd_pop;
  logic [NumStreams-1:0] strm_wr_ready;
  logic [NumStreams-1:0] strm_wr_reserve;
  logic [NumStreams-1:0] strm_wr_push;
  logic [NumStreams-1:0][63:0] strm_wr_data;
  logic [NumStreams-1:0] strm_drained;
  logic [NumStreams-1:0] strm_wr_err;
  logic strm_flush;
  logic stream_clk_en;
  logic perf_fpu_busy;
  logic perf_stream_stall;
  nj_trace_fp_issue_t trace_fp_issue;
  nj_trace_fp_wb_t trace_fp_wb;

  // +fpu_clk_in_reset keeps the FPU leaf clock running during reset (diagnosis of checkers
  // that need a clock edge while reset is asserted); by default the gate follows
  // fpu_clk_en_o alone, as in the core complex.
  bit fpu_clk_in_reset;
  initial fpu_clk_in_reset = $test$plusargs("fpu_clk_in_reset");

  nj_tech_clk_gate u_fpu_gate (
      .clk_i    (clk),
      .en_i     (fpu_clk_en || (fpu_clk_in_reset && !rst_n)),
      .test_en_i(1'b0),
      .clk_o    (clk_fpu)
  );

  nj_fpss #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .clk_fpu_i          (clk_fpu),
      .fpu_clk_en_o       (fpu_clk_en),
      .hart_idx_i         (3'd2),
      .offload_valid_i    (offload_valid),
      .offload_req_i      (offload_req),
      .offload_credit_o   (offload_credit),
      .sync_valid_o       (sync_valid),
      .sync_rsp_o         (sync_rsp),
      .sync_ready_i       (sync_ready),
      .fpss_idle_o        (fpss_idle),
      .streams_drained_o  (streams_drained),
      .caq_pop_o          (caq_pop),
      .caq_discard_cnt_o  (),
      .bus_err_o          (bus_err),
      .dbg_abort_i        (dbg_abort),
      // No debug accesses in this bench (the core is never halted).
      .frep_active_o      (),
      .dbg_fp_req_i       ('0),
      .dbg_fp_rdata_o     (),
      .tcdm_req_valid_o   (tcdm_req_valid),
      .tcdm_req_o         (tcdm_req),
      .tcdm_gnt_i         (tcdm_gnt),
      .tcdm_rsp_i         (tcdm_rsp),
      .strm_rd_valid_i    (strm_rd_valid),
      .strm_rd_data_i     (strm_rd_data),
      .strm_rd_err_i      (strm_rd_err),
      .strm_rd_pop_o      (strm_rd_pop),
      .strm_wr_ready_i    (strm_wr_ready),
      .strm_wr_reserve_o  (strm_wr_reserve),
      .strm_wr_push_o     (strm_wr_push),
      .strm_wr_data_o     (strm_wr_data),
      .strm_drained_i     (strm_drained),
      .strm_wr_err_i      (strm_wr_err),
      .strm_flush_o       (strm_flush),
      .stream_clk_en_o    (stream_clk_en),
      .perf_fpu_busy_o    (perf_fpu_busy),
      .perf_stream_stall_o(perf_stream_stall),
      .trace_fp_issue_o   (trace_fp_issue),
      .trace_fp_wb_o      (trace_fp_wb)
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
      .rsp_we_o   (tcdm_rsp_we)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------------------
  // Program and expectations
  // ---------------------------------------------------------------------------------------
  item_t items[$];
  exp_sync_t exp_sync_q[$];
  exp_val_t exp_f_q[32][$];
  relem_t rq[NumStreams][$];
  exp_val_t exp_x_q[NumStreams][$];
  exp_mem_t exp_mem_q[$];
  logic [31:0] exp_w_q[$];
  bit check_words = 1'b0;
  int exp_caq = -1;
  longint cyc = 0;
  int credits;
  int max_gap = 3;
  int sync_ready_pct = 70;
  int rd_valid_pct = 70;
  int cur_phase = 0;
  int caq_cnt = 0;
  int lsu_rsp_cnt = 0;
  int sync_cnt = 0;
  int fwr_cnt = 0;
  int pop_cnt = 0;
  int push_cnt = 0;
  int item_idx = 0;
  int shown[NumStreams];
  int released[NumStreams];
  int resv[NumStreams];
  int queued[NumStreams];
  int flush_cnt = 0;
  int resets = 0;
  int issue_cnt = 0;
  int busy_cycles = 0;
  longint first_busy = -1;
  longint last_busy = 0;
  real min_fpu_rate = 0.0;
  // Load-to-use latency (+max_load_use=N): cycles from an FP load's issue to the issue of the
  // next instruction when that one is an OP-FP instruction reading the load's destination.
  int max_load_use = 0;
  longint ldu_issue_cyc = -1;
  logic [4:0] ldu_rd;
  int ldu_min = 0;
  int ldu_max = 0;
  int ldu_cnt = 0;
  string prog;
  bit trace = 1'b0;
  int unsigned seed;

  function automatic void fail(string msg);
    $display("TEST FAILED: %s (cycle %0d, program item %0d, line %0d)", msg, cyc, item_idx,
             (item_idx < items.size()) ? items[item_idx].line : -1);
    $fatal(1, "%s", msg);
  endfunction

  task automatic read_program(string name);
    int fd;
    string line;
    int lno;
    int n;
    string tag;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] c;
    logic [63:0] d;
    logic [63:0] e;
    int seg;
    seg = 0;
    fd = $fopen(name, "r");
    if (fd == 0) fail({"cannot open ", name});
    lno = 0;
    while (!$feof(
        fd
    )) begin
      item_t it;
      if ($fgets(line, fd) == 0) break;
      lno++;
      if (line.len() < 1) continue;
      tag = line.substr(0, 0);
      a = '0;
      b = '0;
      c = '0;
      d = '0;
      it.line = lno;
      it.n = 0;
      it.instr = '0;
      it.op_a = '0;
      it.int_result = 1'b0;
      case (tag)
        "I": begin
          n = $sscanf(line, "I %h %h %h", a, b, c);
          it.kind = ItemOffload;
          it.instr = a[31:0];
          it.op_a = b[31:0];
          it.int_result = c[0];
          items.push_back(it);
        end
        "G": begin
          n = $sscanf(line, "G %d", a);
          it.kind = ItemGap;
          it.n = int'(a);
          items.push_back(it);
        end
        "Q": begin
          it.kind = ItemQuiet;
          items.push_back(it);
        end
        "D": begin
          n = $sscanf(line, "D %d", a);
          it.kind = ItemDbg;
          it.n = int'(a);
          items.push_back(it);
        end
        "Z": begin
          n = $sscanf(line, "Z %d %h", a, b);
          seg++;
          it.kind = ItemReset;
          it.n = int'(a);
          it.op_a = b[31:0];
          it.instr = 32'(seg);
          items.push_back(it);
        end
        "P": begin
          n = $sscanf(line, "P %d", a);
          it.kind = ItemRelease;
          it.n = int'(a);
          items.push_back(it);
        end
        "B": begin
          n = $sscanf(line, "B %d", a);
          it.kind = ItemBusErr;
          it.n = int'(a);
          items.push_back(it);
        end
        "S": begin
          n = $sscanf(line, "S %h %h %h", a, b, c);
          exp_sync_q.push_back('{rd: a[4:0], data: b[31:0], discard: c[0], seg: seg});
        end
        "F": begin
          n = $sscanf(line, "F %h %h", a, b);
          exp_f_q[a[4:0]].push_back('{data: b, seg: seg});
        end
        "M": begin
          n = $sscanf(line, "M %h %h %h", a, b, c);
          u_mem.mem[a[15:0]] = b;
          u_mem.set_err(int'(a[15:0]), c[0]);
        end
        "E": begin
          n = $sscanf(line, "E %h %h", a, b);
          exp_mem_q.push_back('{word: int'(a[15:0]), data: b});
        end
        "R": begin
          n = $sscanf(line, "R %h %h %h %h %h", a, b, c, d, e);
          rq[a[1:0]].push_back('{phase: int'(b), data: c, err: d[0], hold: e[0]});
        end
        "X": begin
          n = $sscanf(line, "X %h %h", a, b);
          exp_x_q[a[1:0]].push_back('{data: b, seg: seg});
        end
        "W": begin
          n = $sscanf(line, "W %h", a);
          exp_w_q.push_back(a[31:0]);
          check_words = 1'b1;
        end
        "C": begin
          n = $sscanf(line, "C %h", a);
          exp_caq = int'(a);
        end
        default: ;
      endcase
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------------------
  // Offload driver (falling edge)
  // ---------------------------------------------------------------------------------------
  task automatic wait_quiet();
    int n;
    int q;
    n = 0;
    q = 0;
    while (q < 3) begin
      @(negedge clk);
      if (fpss_idle && credits == int'(Cfg.OffloadDepth) && !sync_valid) q++;
      else q = 0;
      if (++n > 200000) fail("the FP subsystem never became idle");
    end
  endtask

  // Reset in the middle of traffic: expectations of the segment before the reset are
  // dropped (what was in flight may or may not have completed), the stream models and the
  // credits restart.
  task automatic reset_under_traffic(int delay, int seg, int phase);
    repeat (delay) @(negedge clk);
    rst_n = 1'b0;
    offload_valid = 1'b0;
    dbg_abort = 1'b0;
    repeat (3) @(negedge clk);
    while (exp_sync_q.size() != 0 && exp_sync_q[0].seg < seg) void'(exp_sync_q.pop_front());
    for (int r = 0; r < 32; r++) begin
      while (exp_f_q[r].size() != 0 && exp_f_q[r][0].seg < seg) void'(exp_f_q[r].pop_front());
    end
    for (int s = 0; s < NumStreams; s++) begin
      while (exp_x_q[s].size() != 0 && exp_x_q[s][0].seg < seg) void'(exp_x_q[s].pop_front());
      while (rq[s].size() != 0 && rq[s][0].phase < phase) void'(rq[s].pop_front());
      shown[s] = 0;
      resv[s] = 0;
      queued[s] = 0;
      released[s] = 0;
    end
    cur_phase = phase;
    credits = int'(Cfg.OffloadDepth);
    caq_cnt = 0;
    lsu_rsp_cnt = 0;
    resets++;
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // The offload sequence's random draws (gaps, idle payloads).
  nj_tb_rand_pkg::nj_tb_rand rng_test;

  task automatic run_program();
    for (item_idx = 0; item_idx < items.size(); item_idx++) begin
      item_t it;
      it = items[item_idx];
      case (it.kind)
        ItemGap: max_gap = it.n;
        ItemQuiet: wait_quiet();
        ItemDbg: begin
          repeat (it.n) @(negedge clk);
          dbg_abort = 1'b1;
          @(negedge clk);
          dbg_abort = 1'b0;
        end
        ItemRelease: released[it.n] = 1;
        ItemReset: reset_under_traffic(it.n, int'(it.instr), int'(it.op_a));
        ItemBusErr: begin
          if (bus_err !== it.n[0]) fail($sformatf("bus_err_o %0d, expected %0d", bus_err, it.n));
        end
        default: begin
          int gap;
          int w;
          gap = 0;
          if (max_gap > 0) begin
            int r;
            r = rng_test.urange(99);
            if (r >= 70) gap = (r >= 95) ? rng_test.urange(max_gap * 3) : rng_test.urange(max_gap);
          end
          repeat (gap) @(negedge clk);
          w = 0;
          while (credits == 0) begin
            @(negedge clk);
            if (++w > 100000) fail("no offload credit returned");
          end
          offload_valid = 1'b1;
          offload_req.instr = it.instr;
          offload_req.op_a = it.op_a;
          offload_req.op_b = '0;
          offload_req.int_result = it.int_result;
          credits--;
          @(negedge clk);
          offload_valid = 1'b0;
          offload_req = nj_offload_req_t'({rng_test.urandom(), rng_test.urandom(),
                                           rng_test.urandom(), rng_test.urandom()});
        end
      endcase
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Stream models and sync backpressure (falling edge)
  // ---------------------------------------------------------------------------------------
  // The stream models' and the sync backpressure's random draws.
  nj_tb_rand_pkg::nj_tb_rand rng_strm;
  initial rng_strm = new("tb_fpss.streams");

  always @(negedge clk) begin
    sync_ready <= (rng_strm.urange(99) < sync_ready_pct);
    for (int s = 0; s < NumStreams; s++) begin
      // read side: an element once presented stays valid until popped
      if (!shown[s] && rq[s].size() != 0 && rq[s][0].phase == cur_phase &&
          (!rq[s][0].hold || released[s] != 0) && rng_strm.urange(
              99
          ) < rd_valid_pct) begin
        shown[s] = 1;
      end
      strm_rd_valid[s] <= shown[s] != 0;
      strm_rd_data[s] <= shown[s] != 0 ? rq[s][0].data : rng_strm.next64();
      strm_rd_err[s] <= shown[s] != 0 ? rq[s][0].err : 1'(rng_strm.urandom());
      // write side
      if (queued[s] > 0 && rng_strm.urange(1) == 0) queued[s]--;
      strm_wr_ready[s] <= (resv[s] + queued[s] < int'(Depth));
      strm_drained[s] <= (resv[s] == 0 && queued[s] == 0);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Monitors (rising edge)
  // ---------------------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      cyc <= cyc + 1;
      if (offload_credit) begin
        credits++;
        if (credits > int'(Cfg.OffloadDepth)) fail("more credits returned than offloads sent");
      end
      if (perf_fpu_busy) begin
        busy_cycles++;
        if (first_busy < 0) first_busy = cyc;
        last_busy = cyc;
      end
      if (trace_fp_issue.valid) begin
        logic [31:0] w;
        w = trace_fp_issue.instr;
        issue_cnt++;
        if (check_words) begin
          if (exp_w_q.size() == 0) fail($sformatf("unexpected issue of %h", w));
          if (w !== exp_w_q[0]) fail($sformatf("issued %h, expected %h", w, exp_w_q[0]));
          void'(exp_w_q.pop_front());
        end
        if (ldu_issue_cyc >= 0 && w[6:0] == 7'h53 && (w[19:15] == ldu_rd || w[24:20] == ldu_rd))
        begin
          int lat;
          lat = int'(cyc - ldu_issue_cyc);
          ldu_min = (ldu_cnt == 0 || lat < ldu_min) ? lat : ldu_min;
          ldu_max = (ldu_cnt == 0 || lat > ldu_max) ? lat : ldu_max;
          ldu_cnt++;
        end
        ldu_issue_cyc = (w[6:0] == 7'h07) ? cyc : -1;
        ldu_rd = w[11:7];
      end
      if (trace && trace_fp_issue.valid) $display("%0d: issue %h", cyc, trace_fp_issue.instr);
      if (trace && trace_fp_wb.valid)
        $display("%0d: wb f%0d %h", cyc, trace_fp_wb.rd, trace_fp_wb.data);
      if (trace && offload_valid)
        $display("%0d: offload %h %h", cyc, offload_req.instr, offload_req.op_a);
      if (trace && sync_valid && sync_ready)
        $display("%0d: sync x%0d %h %0d", cyc, sync_rsp.rd, sync_rsp.data, sync_rsp.discard);
      if (sync_valid && sync_ready) begin
        exp_sync_t e;
        if (exp_sync_q.size() == 0)
          fail($sformatf("unexpected sync response rd %0d data %h", sync_rsp.rd, sync_rsp.data));
        e = exp_sync_q.pop_front();
        if (sync_rsp.rd !== e.rd || sync_rsp.discard !== e.discard ||
            (!e.discard && sync_rsp.data !== e.data)) begin
          fail($sformatf(
               "sync response rd %0d data %h discard %0d, expected rd %0d data %h %0d",
               sync_rsp.rd,
               sync_rsp.data,
               sync_rsp.discard,
               e.rd,
               e.data,
               e.discard
               ));
        end
        sync_cnt++;
      end
      if (trace_fp_wb.valid) begin
        logic [63:0] e;
        if (exp_f_q[trace_fp_wb.rd].size() == 0) begin
          fail($sformatf("unexpected write of f%0d = %h", trace_fp_wb.rd, trace_fp_wb.data));
        end
        e = exp_f_q[trace_fp_wb.rd].pop_front().data;
        if (trace_fp_wb.data[Flen-1:0] !== e[Flen-1:0]) begin
          fail($sformatf("f%0d written %h, expected %h", trace_fp_wb.rd, trace_fp_wb.data, e));
        end
        fwr_cnt++;
      end
      if (tcdm_rsp.valid) lsu_rsp_cnt++;
      if (caq_pop) begin
        caq_cnt++;
        if (caq_cnt > lsu_rsp_cnt) fail("caq_pop_o before the FP memory operation completed");
      end
      for (int s = 0; s < NumStreams; s++) begin
        if (strm_rd_pop[s]) begin
          if (!strm_rd_valid[s]) fail($sformatf("pop of stream %0d without an element", s));
          void'(rq[s].pop_front());
          shown[s] = 0;
          released[s] = 0;
          pop_cnt++;
        end
        if (strm_wr_reserve[s]) begin
          if (!strm_wr_ready[s]) fail($sformatf("reservation on stream %0d without a slot", s));
          resv[s]++;
        end
        if (strm_wr_push[s]) begin
          logic [63:0] e;
          if (resv[s] == 0) fail($sformatf("push to stream %0d without a reservation", s));
          resv[s]--;
          queued[s]++;
          if (exp_x_q[s].size() == 0) fail($sformatf("unexpected push to stream %0d", s));
          e = exp_x_q[s].pop_front().data;
          if (strm_wr_data[s][Flen-1:0] !== e[Flen-1:0]) begin
            fail($sformatf("stream %0d push %h, expected %h", s, strm_wr_data[s], e));
          end
          push_cnt++;
        end
      end
      if (strm_flush) begin
        flush_cnt++;
        for (int s = 0; s < NumStreams; s++) begin
          while (rq[s].size() != 0 && rq[s][0].phase <= cur_phase) void'(rq[s].pop_front());
          shown[s] = 0;
          resv[s] = 0;
          released[s] = 0;
        end
        cur_phase++;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------------------
  initial begin
    longint t0;
    offload_valid = 1'b0;
    offload_req = '0;
    dbg_abort = 1'b0;
    strm_wr_err = '0;
    sync_ready = 1'b0;
    strm_rd_valid = '0;
    strm_rd_data = '0;
    strm_rd_err = '0;
    strm_wr_ready = '0;
    strm_drained = '1;
    for (int s = 0; s < NumStreams; s++) begin
      shown[s] = 0;
      resv[s] = 0;
      queued[s] = 0;
      released[s] = 0;
    end
    credits = int'(Cfg.OffloadDepth);
    // a falling reset edge, so that registers on the gated FPU clock are reset too
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("prog=%s", prog)) prog = "prog_1.txt";
    if (!$value$plusargs("sync_ready_pct=%d", sync_ready_pct)) sync_ready_pct = 70;
    if (!$value$plusargs("rd_valid_pct=%d", rd_valid_pct)) rd_valid_pct = 70;
    if (!$value$plusargs("gnt_pct=%d", u_mem.gnt_pct)) u_mem.gnt_pct = 60;
    if (!$value$plusargs("min_fpu_rate=%f", min_fpu_rate)) min_fpu_rate = 0.0;
    if (!$value$plusargs("max_load_use=%d", max_load_use)) max_load_use = 0;
    rng_test = new("tb_fpss.test");
    u_mem.fill(seed);
    read_program(prog);
    $display("%s: %0d program items, %0d sync responses, grant %0d%%, sync_ready %0d%%", prog,
             items.size(), exp_sync_q.size(), u_mem.gnt_pct, sync_ready_pct);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    t0 = cyc;
    run_program();
    wait_quiet();
    if (exp_sync_q.size() != 0) fail($sformatf("%0d sync responses missing", exp_sync_q.size()));
    for (int r = 0; r < 32; r++) begin
      if (exp_f_q[r].size() != 0) begin
        fail($sformatf(
             "%0d writes of f%0d missing, next %h", exp_f_q[r].size(), r, exp_f_q[r][0].data));
      end
    end
    for (int s = 0; s < NumStreams; s++) begin
      if (exp_x_q[s].size() != 0)
        fail($sformatf("%0d pushes to stream %0d missing", exp_x_q[s].size(), s));
      if (rq[s].size() != 0)
        fail($sformatf("%0d elements of stream %0d not consumed", rq[s].size(), s));
    end
    if (exp_w_q.size() != 0) begin
      fail($sformatf("%0d instructions not issued, next %h", exp_w_q.size(), exp_w_q[0]));
    end
    foreach (exp_mem_q[i]) begin
      if (u_mem.mem[exp_mem_q[i].word] !== exp_mem_q[i].data) begin
        fail($sformatf(
             "TCDM word %h is %h, expected %h",
             exp_mem_q[i].word,
             u_mem.mem[exp_mem_q[i].word],
             exp_mem_q[i].data
             ));
      end
    end
    if (caq_cnt != exp_caq) fail($sformatf("%0d caq_pop_o pulses, expected %0d", caq_cnt, exp_caq));
    $display("%0d sync responses, %0d FP register writes, %0d stream pops, %0d pushes,", sync_cnt,
             fwr_cnt, pop_cnt, push_cnt);
    $display("%0d FP loads and stores, %0d stream flushes, %0d instructions issued, %0d resets",
             caq_cnt, flush_cnt, issue_cnt, resets);
    $display("PERF fpss_program_cycles = %0d cycles", cyc - t0);
    $display("PERF fpss_fpu_busy_cycles = %0d cycles", busy_cycles);
    if (busy_cycles > 0) begin
      real rate;
      rate = real'(busy_cycles) / real'(last_busy - first_busy + 1);
      // FPU operations per cycle from the first to the last operation the FPU accepted
      $display("PERF fpss_fpu_ops_per_cycle = %0.3f", rate);
      if (rate < min_fpu_rate) begin
        fail($sformatf("%0.3f FPU operations per cycle, target %0.2f", rate, min_fpu_rate));
      end
    end
    if (max_load_use > 0) begin
      if (ldu_cnt == 0) fail("no FP load followed by a dependent operation");
      $display("PERF fpss_load_to_use = %0d cycles (min %0d over %0d loads)", ldu_max, ldu_min,
               ldu_cnt);
      if (ldu_max > max_load_use) begin
        fail($sformatf("load-to-use latency %0d cycles, target %0d", ldu_max, max_load_use));
      end
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    longint limit;
    if (!$value$plusargs("timeout=%d", limit)) limit = 3000000;
    #(limit * 10);
    fail("timeout");
  end

endmodule
