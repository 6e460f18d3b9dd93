// tb_stream_gather_scatter: designer's directed bench of the stream units' indirect mode.
//
// Two nj_stream units and their port muxes wired as in the core complex (unit 0's partner
// is unit 1 and the other way round) on a shared two-port TCDM memory model. The bench plays
// the FP subsystem: unit 0 runs gathers (pops with random gaps) and scatters (reservation
// and push together), unit 1 optionally runs a long affine read job so that unit 0's index
// fetches share its own port. Expected values come from the bench's own reading of the
// stream chapter (index at the walked address, element at data_base + (index << SHIFT),
// error elements for addresses outside the TCDM and for uncorrectable index words, later
// index wins on a scatter). Tests (+test=): gather, scatter, errors, perf (one file each).
// The pops, the test sequence and the memory model draw from generators of their own
// (nj_tb_rand_pkg), seeded from +seed= and their names.
`ifndef NJ_CFG_SEL
`define NJ_CFG_SEL 0
`endif
module tb_stream_gather_scatter;
  import nj_pkg::*;

  localparam nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::cfg_select(`NJ_CFG_SEL);
  localparam int unsigned S = 2;
  localparam int unsigned Flen = Cfg.Flen;
  localparam int unsigned ElemBytes = Flen / 8;
  localparam int unsigned ElemShift = (Flen == 64) ? 3 : 2;
  localparam logic [31:0] TcdmBase = Cfg.ClusterBase;
  localparam int unsigned Words = Cfg.TcdmBytes / 8;

  localparam int unsigned RegStatus = 0;
  localparam int unsigned RegBound = 2;
  localparam int unsigned RegStride = 6;
  localparam int unsigned RegIdxCfg = 10;
  localparam int unsigned RegDataBase = 11;
  localparam int unsigned RegRptr = 24;
  localparam int unsigned RegWptr = 28;

  typedef struct {
    logic [63:0] data;
    bit          err;
  } elem_t;

  logic clk;
  logic rst_n;
  logic [S-1:0] scfg_valid;
  nj_scfg_req_t scfg_req;
  logic [S-1:0] scfg_ready;
  nj_scfg_rsp_t [S-1:0] scfg_rsp;
  logic [S-1:0] own_valid;
  nj_tcdm_req_t [S-1:0] own_req;
  logic [S-1:0] own_gnt;
  nj_tcdm_rsp_t [S-1:0] own_rsp;
  logic [S-1:0] lend_valid;
  nj_tcdm_req_t [S-1:0] lend_req;
  logic [S-1:0] lend_gnt;
  nj_tcdm_rsp_t [S-1:0] lend_rsp;
  logic [S-1:0] lend_ok;
  logic [S-1:0] port_busy;
  logic [S-1:0] port_valid;
  nj_tcdm_req_t [S-1:0] port_req;
  logic [S-1:0] port_gnt;
  nj_tcdm_rsp_t [S-1:0] port_rsp;
  logic [S-1:0] rd_valid;
  logic [S-1:0][63:0] rd_data;
  logic [S-1:0] rd_err;
  logic [S-1:0] rd_pop;
  logic [S-1:0] wr_ready;
  logic [S-1:0] wr_reserve;
  logic [S-1:0][63:0] wr_data;
  logic flush;
  logic [S-1:0] drained;
  logic [S-1:0] active;
  logic [S-1:0] wr_err;

  for (genvar s = 0; s < S; s++) begin : gen_unit
    nj_stream #(
        .Cfg(Cfg)
    ) u_dut (
        .clk_i           (clk),
        .rst_ni          (rst_n),
        .hart_idx_i      (3'd1),
        .scfg_valid_i    (scfg_valid[s]),
        .scfg_req_i      (scfg_req),
        .scfg_ready_o    (scfg_ready[s]),
        .scfg_rsp_o      (scfg_rsp[s]),
        .tcdm_req_valid_o(own_valid[s]),
        .tcdm_req_o      (own_req[s]),
        .tcdm_gnt_i      (own_gnt[s]),
        .tcdm_rsp_i      (own_rsp[s]),
        .lend_req_valid_o(lend_valid[s]),
        .lend_req_o      (lend_req[s]),
        .lend_gnt_i      (lend_gnt[(s+1)%S]),
        .lend_rsp_i      (lend_rsp[(s+1)%S]),
        .lend_ok_i       (lend_ok[(s+1)%S]),
        .port_busy_o     (port_busy[s]),
        .rd_valid_o      (rd_valid[s]),
        .rd_data_o       (rd_data[s]),
        .rd_err_o        (rd_err[s]),
        .rd_pop_i        (rd_pop[s]),
        .wr_ready_o      (wr_ready[s]),
        .wr_reserve_i    (wr_reserve[s]),
        .wr_push_i       (wr_reserve[s]),
        .wr_data_i       (wr_data[s]),
        .flush_i         (flush),
        .drained_o       (drained[s]),
        .active_o        (active[s]),
        .wr_err_o        (wr_err[s])
    );

    nj_stream_port_mux u_port_mux (
        .clk_i           (clk),
        .rst_ni          (rst_n),
        .own_req_valid_i (own_valid[s]),
        .own_req_i       (own_req[s]),
        .own_gnt_o       (own_gnt[s]),
        .own_rsp_o       (own_rsp[s]),
        .own_port_busy_i (port_busy[s]),
        .lend_req_valid_i(lend_valid[(s+S-1)%S]),
        .lend_req_i      (lend_req[(s+S-1)%S]),
        .lend_gnt_o      (lend_gnt[s]),
        .lend_rsp_o      (lend_rsp[s]),
        .lend_ok_o       (lend_ok[s]),
        .port_req_valid_o(port_valid[s]),
        .port_req_o      (port_req[s]),
        .port_gnt_i      (port_gnt[s]),
        .port_rsp_i      (port_rsp[s])
    );
  end

  nj_stream_gs_mem #(
      .Cfg  (Cfg),
      .Ports(S)
  ) u_mem (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(port_valid),
      .req_i      (port_req),
      .gnt_o      (port_gnt),
      .rsp_o      (port_rsp)
  );

  // ---------------------------------------------------------------------------------------
  // Bench state and FP-subsystem side
  // ---------------------------------------------------------------------------------------
  int errors = 0;
  longint cyc = 0;
  int unsigned pop_pct[S] = '{100, 100};
  elem_t got[S][$];
  longint first_pop[S];
  longint last_pop[S];
  logic [63:0] push_q[$];
  int wr_err_cnt = 0;
  int lend_grants = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(string msg);
    $display("ERROR %0t: %s", $time, msg);
    errors++;
  endfunction

  // Random draws of the pops and of the test sequence (nj_tb_rand_pkg).
  nj_tb_rand_pkg::nj_tb_rand rng_pop;
  nj_tb_rand_pkg::nj_tb_rand rng_test;
  initial rng_pop = new("tb_stream_gather_scatter.pop");

  always @(negedge clk) begin
    for (int s = 0; s < S; s++) begin
      rd_pop[s] <= rd_valid[s] && (rng_pop.urange(99) < pop_pct[s]);
    end
    wr_reserve[0] <= wr_ready[0] && (push_q.size() != 0);
    wr_data[0] <= (push_q.size() != 0) ? push_q[0] : '0;
    wr_reserve[1] <= 1'b0;
    wr_data[1] <= '0;
  end

  always @(posedge clk) begin
    cyc <= cyc + 1;
    for (int s = 0; s < S; s++) begin
      if (rst_n && rd_pop[s]) begin
        got[s].push_back('{data: rd_data[s], err: rd_err[s]});
        if (first_pop[s] < 0) first_pop[s] = cyc;
        last_pop[s] = cyc;
      end
    end
    if (rst_n && wr_reserve[0]) void'(push_q.pop_front());
    if (rst_n && wr_err[0]) wr_err_cnt++;
    if (rst_n && lend_gnt[1]) lend_grants++;
  end

  // ---------------------------------------------------------------------------------------
  // Configuration access and the bench's model
  // ---------------------------------------------------------------------------------------
  task automatic scfg_access(int s, bit write, int idx, logic [31:0] value,
                             output logic [31:0] rdata);
    @(negedge clk);
    scfg_valid[s] = 1'b1;
    scfg_req.write = write;
    scfg_req.stream = 2'(s);
    scfg_req.reg_idx = 5'(idx);
    scfg_req.wdata = value;
    do @(posedge clk); while (!scfg_ready[s]);
    @(negedge clk);
    scfg_valid[s] = 1'b0;
    rdata = scfg_rsp[s].rdata;
  endtask

  task automatic scfgw(int s, int idx, logic [31:0] value);
    logic [31:0] d;
    scfg_access(s, 1'b1, idx, value, d);
  endtask

  task automatic scfgr(int s, int idx, output logic [31:0] value);
    scfg_access(s, 1'b0, idx, '0, value);
  endtask

  task automatic wait_idle(int s, output logic [31:0] st);
    int n = 0;
    do begin
      scfgr(s, RegStatus, st);
      n++;
      if (n > 20000) begin
        fail($sformatf("unit %0d never idle", s));
        return;
      end
    end while (st[0] || st[1]);
  endtask

  function automatic logic [7:0] mem_byte(logic [31:0] a);
    logic [63:0] w = u_mem.mem[(a-TcdmBase)>>3];
    return w[a[2:0]*8+:8];
  endfunction

  function automatic bit out_of_tcdm(longint unsigned e);
    return (e < longint'(TcdmBase)) || (e >= longint'(TcdmBase) + longint'(Cfg.TcdmBytes));
  endfunction

  // Index k of a walk over idx_base with the given byte stride.
  function automatic logic [31:0] index_at(logic [31:0] a, int size);
    logic [31:0] v = '0;
    for (int b = 0; b < (1 << size); b++) v[b*8+:8] = mem_byte(a + 32'(b));
    return v;
  endfunction

  // Expected element of a gather: data and error (stream chapter, indirect mode).
  function automatic elem_t expect_elem(logic [31:0] ia, int size, int shift, logic [31:0] dbase);
    elem_t r;
    longint unsigned e;
    logic [63:0] w;
    e = longint'(dbase) + (longint'(index_at(ia, size)) << shift);
    r.err = out_of_tcdm(e) || (e % ElemBytes != 0) || u_mem.err_word[(ia - TcdmBase) >> 3];
    r.data = '0;
    if (!r.err) begin
      w = u_mem.mem[(e - longint'(TcdmBase)) >> 3];
      r.data = (Flen == 64) ? w : {32'h0, (e[2] ? w[63:32] : w[31:0])};
    end
    return r;
  endfunction

  // Writes n indices of the given size at ia with byte stride, values from vals.
  function automatic void put_indices(logic [31:0] ia, int size, int stride, int unsigned vals[$]);
    for (int k = 0; k < vals.size(); k++) begin
      logic [31:0] a = ia + 32'(k * stride);
      for (int b = 0; b < (1 << size); b++) begin
        u_mem.mem[(a-TcdmBase)>>3][(a[2:0]+3'(b))*8+:8] = vals[k][b*8+:8];
      end
    end
  endfunction

  task automatic launch_indirect(int s, bit write, int size, int shift, logic [31:0] dbase,
                                 logic [31:0] ia, int n, int stride);
    scfgw(s, RegIdxCfg, 32'(size) | (32'(shift) << 4) | (32'h1 << 8));
    scfgw(s, RegDataBase, dbase);
    scfgw(s, RegBound, 32'(n - 1));
    scfgw(s, RegStride, 32'(stride));
    scfgw(s, write ? RegWptr : RegRptr, ia);
    scfgw(s, RegIdxCfg, 32'h0);
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    flush = 1'b0;
    scfg_valid = '0;
    scfg_req = '0;
    for (int s = 0; s < S; s++) begin
      got[s].delete();
      first_pop[s] = -1;
      last_pop[s] = -1;
    end
    push_q.delete();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic check_gather(string name, logic [31:0] ia, int size, int shift, logic [31:0] dbase,
                              int n, int stride);
    elem_t e;
    // BUSY falls when the last element is in the FIFO: wait for the consumer to pop it.
    for (int t = 0; t < 1000 && got[0].size() < n; t++) @(posedge clk);
    repeat (3) @(posedge clk);
    if (got[0].size() != n) begin
      fail($sformatf("%s: %0d elements popped, expected %0d", name, got[0].size(), n));
      return;
    end
    for (int k = 0; k < n; k++) begin
      e = expect_elem(ia + 32'(k * stride), size, shift, dbase);
      if (e.err != got[0][k].err || (!e.err && e.data != got[0][k].data)) begin
        fail($sformatf(
             "%s: element %0d got %h err %0d, expected %h err %0d",
             name,
             k,
             got[0][k].data,
             got[0][k].err,
             e.data,
             e.err
             ));
        return;
      end
    end
  endtask

  `include "nj_stream_gs_test_gather.svh"
  `include "nj_stream_gs_test_scatter.svh"
  `include "nj_stream_gs_test_errors.svh"
  `include "nj_stream_gs_test_perf.svh"

  initial begin
    string test;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test)) test = "gather";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_test = new("tb_stream_gather_scatter.test");
    for (int i = 0; i < Words; i++) u_mem.mem[i] = rng_test.next64();
    u_mem.clear_err();
    reset_all();
    case (test)
      "gather": test_gather();
      "scatter": test_scatter();
      "errors": test_errors();
      "perf": test_perf();
      default: fail({"unknown test ", test});
    endcase
    repeat (10) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    #50ms;
    $display("TEST FAILED (timeout)");
    $finish;
  end

endmodule
