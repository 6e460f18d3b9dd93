// tb_axi_path: self-checking bench of the host's AXI path, written from the AXI chapter:
// SoC-clock host manager -> nj_axi_cdc_bridge -> nj_axi_interconnect -> nj_axi_to_tcdm ->
// nj_tcdm, with the control window served by a memory subordinate of the bench, the DMA
// window by nj_axi_err_sub, and the external port through the second nj_axi_cdc_bridge to
// a SoC-clock memory subordinate. A second manager (the L1 refill port) reads TCDM and
// external memory at the same time.
//
// Expected data come from byte-array models updated in AW order (the path keeps a single
// manager's writes in order) and epochs that never read what is being written. Checked:
// data on the active byte lanes, resp (OKAY, SLVERR beyond the implemented TCDM, DECERR
// for the DMA window, the reserved range and addresses outside the window), R last, every
// burst type and size, random backpressure on every channel, several outstanding
// transactions with random IDs, and reset under traffic. Plusargs: +seed=N, +epochs=N.
`timescale 1ns / 1ps

`ifndef NJ_CFG_SEL
`define NJ_CFG_SEL 0
`endif

module tb_axi_path;
  import nj_pkg::*;

  localparam nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::cfg_select(`NJ_CFG_SEL);
  localparam int unsigned P = nj_cfg_pkg::tcdm_ports(Cfg);
  localparam logic [31:0] Base = Cfg.ClusterBase;
  localparam logic [31:0] TcdmBytes = Cfg.TcdmBytes;
  // Host-written TCDM area and the area only read (by both managers).
  localparam logic [31:0] RoBytes = 32'h1000;
  localparam logic [31:0] RwBase = 32'h1000;
  localparam logic [31:0] RwBytes = 32'h3000;
  localparam logic [31:0] ExtBase = 32'h8000_0000;

  // Regions of a host transaction.
  localparam int unsigned RegTcdm = 0;
  localparam int unsigned RegTcdmOor = 1;
  localparam int unsigned RegCtrl = 2;
  localparam int unsigned RegDma = 3;
  localparam int unsigned RegReserved = 4;
  localparam int unsigned RegOutside = 5;

  // ---------------------------------------------------------------------------------------
  // Clocks and resets
  // ---------------------------------------------------------------------------------------
  logic clk;
  logic soc_clk;
  logic rst_n;
  logic soc_rst_n;
  initial clk = 1'b0;
  initial soc_clk = 1'b0;
  always #1 clk = !clk;
  always #1.25 soc_clk = !soc_clk;

  // ---------------------------------------------------------------------------------------
  // DUT chain
  // ---------------------------------------------------------------------------------------
  nj_axi_req_t host_req;
  nj_axi_rsp_t host_rsp;
  nj_axi_rsp_t ctrl_rsp;
  // Each channel of the host manager and of the control-window subordinate has its own
  // driving process; the structs are assembled from them.
  logic       h_aw_valid;
  nj_axi_ax_t h_aw;
  logic       h_w_valid;
  nj_axi_w_t  h_w;
  logic       h_b_ready;
  logic       h_ar_valid;
  nj_axi_ax_t h_ar;
  logic       h_r_ready;
  logic       c_aw_ready;
  logic       c_w_ready;
  logic       c_b_valid;
  nj_axi_b_t  c_b;
  logic       c_ar_ready;
  logic       c_r_valid;
  nj_axi_r_t  c_r;

  always_comb begin : proc_host_req
    host_req.aw_valid = h_aw_valid;
    host_req.aw = h_aw;
    host_req.w_valid = h_w_valid;
    host_req.w = h_w;
    host_req.b_ready = h_b_ready;
    host_req.ar_valid = h_ar_valid;
    host_req.ar = h_ar;
    host_req.r_ready = h_r_ready;
  end

  always_comb begin : proc_ctrl_rsp
    ctrl_rsp.aw_ready = c_aw_ready;
    ctrl_rsp.w_ready = c_w_ready;
    ctrl_rsp.b_valid = c_b_valid;
    ctrl_rsp.b = c_b;
    ctrl_rsp.ar_ready = c_ar_ready;
    ctrl_rsp.r_valid = c_r_valid;
    ctrl_rsp.r = c_r;
  end
  assign sub_rsp[1] = ctrl_rsp;
  nj_axi_req_t [2:0] mgr_req;
  nj_axi_rsp_t [2:0] mgr_rsp;
  nj_axi_req_t [3:0] sub_req;
  nj_axi_rsp_t [3:0] sub_rsp;
  nj_axi_req_t ext_req;
  nj_axi_rsp_t ext_rsp;

  logic         [P-1:0] tcdm_req_valid;
  nj_tcdm_req_t [P-1:0] tcdm_req;
  logic         [P-1:0] tcdm_gnt;
  nj_tcdm_rsp_t [P-1:0] tcdm_rsp;
  nj_pkg::nj_tcdm_src_e [P-1:0] tcdm_src;

  nj_axi_cdc_bridge u_host_bridge (
      .src_clk_i (soc_clk),
      .src_rst_ni(soc_rst_n),
      .src_req_i (host_req),
      .src_rsp_o (host_rsp),
      .dst_clk_i (clk),
      .dst_rst_ni(rst_n),
      .dst_req_o (mgr_req[0]),
      .dst_rsp_i (mgr_rsp[0])
  );

  // The bridges' checkers (no drain on either face).
  nj_axi_cdc_bridge_checker u_host_bridge_checker (
      .src_clk_i  (soc_clk),
      .src_rst_ni (soc_rst_n),
      .src_req_i  (host_req),
      .src_rsp_i  (host_rsp),
      .src_drain_i(1'b0),
      .dst_clk_i  (clk),
      .dst_rst_ni (rst_n),
      .dst_req_i  (mgr_req[0]),
      .dst_rsp_i  (mgr_rsp[0]),
      .dst_drain_i(1'b0)
  );

  nj_axi_interconnect #(
      .Cfg(Cfg)
  ) u_interconnect (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .mgr_req_i(mgr_req),
      .mgr_rsp_o(mgr_rsp),
      .sub_req_o(sub_req),
      .sub_rsp_i(sub_rsp)
  );

  nj_axi_to_tcdm #(
      .Cfg(Cfg)
  ) u_axi_to_tcdm (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .axi_req_i       (sub_req[0]),
      .axi_rsp_o       (sub_rsp[0]),
      .tcdm_req_valid_o(tcdm_req_valid[P-1]),
      .tcdm_req_o      (tcdm_req[P-1]),
      .tcdm_gnt_i      (tcdm_gnt[P-1]),
      .tcdm_rsp_i      (tcdm_rsp[P-1]),
      .tcdm_src_o      (tcdm_src[P-1])
  );

  assign tcdm_req_valid[P-2:0] = '0;
  assign tcdm_req[P-2:0] = '0;
  assign tcdm_src[P-2:0] = '0;

  nj_tcdm #(
      .Cfg(Cfg)
  ) u_tcdm (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .init_rst_ni     (rst_n),
      .port_req_valid_i(tcdm_req_valid),
      .port_req_i      (tcdm_req),
      .port_src_i      (tcdm_src),
      .port_gnt_o      (tcdm_gnt),
      .port_rsp_o      (tcdm_rsp),
      // Scrubber off, no injection: the path under test is the host's.
      .cfg_i           ('0),
      .status_o        (),
      .ecc_o           (),
      .mbist_en_i      (1'b0),
      .mbist_req_i     (1'b0),
      .mbist_we_i      (1'b0),
      .mbist_bank_i    ('0),
      .mbist_row_i     ('0),
      .mbist_wdata_i   ('0),
      .mbist_rdata_o   (),
      .mbist_rvalid_o  ()
  );

  nj_axi_err_sub u_dma_err (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .axi_req_i(sub_req[2]),
      .axi_rsp_o(sub_rsp[2])
  );

  nj_axi_cdc_bridge u_ext_bridge (
      .src_clk_i (clk),
      .src_rst_ni(rst_n),
      .src_req_i (sub_req[3]),
      .src_rsp_o (sub_rsp[3]),
      .dst_clk_i (soc_clk),
      .dst_rst_ni(soc_rst_n),
      .dst_req_o (ext_req),
      .dst_rsp_i (ext_rsp)
  );

  nj_axi_cdc_bridge_checker u_ext_bridge_checker (
      .src_clk_i  (clk),
      .src_rst_ni (rst_n),
      .src_req_i  (sub_req[3]),
      .src_rsp_i  (sub_rsp[3]),
      .src_drain_i(1'b0),
      .dst_clk_i  (soc_clk),
      .dst_rst_ni (soc_rst_n),
      .dst_req_i  (ext_req),
      .dst_rsp_i  (ext_rsp),
      .dst_drain_i(1'b0)
  );

  assign mgr_req[2] = '0;

  // ---------------------------------------------------------------------------------------
  // Models
  // ---------------------------------------------------------------------------------------
  logic [7:0] tcdm_model[int unsigned];  // byte offset in TCDM -> byte
  logic [7:0] ctrl_model[int unsigned];  // expected: byte offset in the control window
  logic [7:0] ctrl_mem[int unsigned];  // the control-window subordinate's own storage
  int unsigned errors;
  int unsigned checked_beats;
  int unsigned combo_seen[2][3][4];  // write, burst, size
  int unsigned region_seen[6];
  logic traffic_enable;

  function automatic logic [7:0] ext_byte(logic [31:0] a);
    return a[7:0] ^ a[15:8] ^ 8'h5a;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Host manager (SoC clock): AW, W, B, AR, R processes with random valid gaps and ready
  // ---------------------------------------------------------------------------------------
  nj_axi_txn aw_q[$];
  nj_axi_txn w_q[$];
  nj_axi_txn b_exp[16][$];
  nj_axi_txn ar_q[$];
  nj_axi_txn r_exp[16][$];
  int unsigned host_outstanding;
  int unsigned bp_pct;  // backpressure percentage on every channel

  function automatic logic go();
    return $urandom_range(99) >= bp_pct;
  endfunction

  always @(posedge soc_clk or negedge soc_rst_n) begin : proc_host_aw
    if (!soc_rst_n) begin
      h_aw_valid <= 1'b0;
    end else begin
      if (host_req.aw_valid && host_rsp.aw_ready) begin
        w_q.push_back(aw_q[0]);
        b_exp[aw_q[0].id[3:0]].push_back(aw_q[0]);
        void'(aw_q.pop_front());
      end
      if (!host_req.aw_valid || host_rsp.aw_ready) begin
        if ((aw_q.size() > 0) && go()) begin
          h_aw_valid <= 1'b1;
          h_aw.id <= aw_q[0].id;
          h_aw.addr <= aw_q[0].addr;
          h_aw.len <= 8'(aw_q[0].len);
          h_aw.size <= 3'(aw_q[0].size);
          h_aw.burst <= aw_q[0].burst;
          h_aw.lock <= 1'b0;
          h_aw.cache <= 4'h2;
          h_aw.prot <= 3'b010;
          h_aw.qos <= 4'h0;
        end else begin
          h_aw_valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge soc_clk or negedge soc_rst_n) begin : proc_host_w
    if (!soc_rst_n) begin
      h_w_valid <= 1'b0;
    end else begin
      if (host_req.w_valid && host_rsp.w_ready) begin
        w_q[0].beat++;
        if (w_q[0].beat > w_q[0].len) void'(w_q.pop_front());
      end
      if (!host_req.w_valid || host_rsp.w_ready) begin
        if ((w_q.size() > 0) && go()) begin
          h_w_valid <= 1'b1;
          h_w.data <= w_q[0].data[w_q[0].beat];
          h_w.strb <= w_q[0].strb[w_q[0].beat];
          h_w.last <= (w_q[0].beat == w_q[0].len);
        end else begin
          h_w_valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge soc_clk or negedge soc_rst_n) begin : proc_host_b
    if (!soc_rst_n) begin
      h_b_ready <= 1'b0;
    end else begin
      if (host_rsp.b_valid && host_req.b_ready) begin
        automatic int unsigned id = host_rsp.b.id[3:0];
        if (b_exp[id].size() == 0) begin
          $display("ERROR host B with ID %0d and no write outstanding", id);
          errors++;
        end else begin
          if (host_rsp.b.resp != b_exp[id][0].resp) begin
            $display("ERROR host B ID %0d addr %h: resp %0d expected %0d", id, b_exp[id][0].addr,
                     host_rsp.b.resp, b_exp[id][0].resp);
            errors++;
          end
          if (host_rsp.b.id[7:4] != 4'h0) begin
            $display("ERROR host B ID upper bits not zero: %h", host_rsp.b.id);
            errors++;
          end
          void'(b_exp[id].pop_front());
          host_outstanding--;
        end
      end
      h_b_ready <= go();
    end
  end

  always @(posedge soc_clk or negedge soc_rst_n) begin : proc_host_ar
    if (!soc_rst_n) begin
      h_ar_valid <= 1'b0;
    end else begin
      if (host_req.ar_valid && host_rsp.ar_ready) begin
        r_exp[ar_q[0].id[3:0]].push_back(ar_q[0]);
        void'(ar_q.pop_front());
      end
      if (!host_req.ar_valid || host_rsp.ar_ready) begin
        if ((ar_q.size() > 0) && go()) begin
          h_ar_valid <= 1'b1;
          h_ar.id <= ar_q[0].id;
          h_ar.addr <= ar_q[0].addr;
          h_ar.len <= 8'(ar_q[0].len);
          h_ar.size <= 3'(ar_q[0].size);
          h_ar.burst <= ar_q[0].burst;
          h_ar.lock <= 1'b0;
          h_ar.cache <= 4'h2;
          h_ar.prot <= 3'b010;
          h_ar.qos <= 4'h0;
        end else begin
          h_ar_valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge soc_clk or negedge soc_rst_n) begin : proc_host_r
    if (!soc_rst_n) begin
      h_r_ready <= 1'b0;
    end else begin
      if (host_rsp.r_valid && host_req.r_ready) begin
        automatic int unsigned id = host_rsp.r.id[3:0];
        if (r_exp[id].size() == 0) begin
          $display("ERROR host R with ID %0d and no read outstanding", id);
          errors++;
        end else begin
          automatic nj_axi_txn t = r_exp[id][0];
          automatic logic [7:0] lanes = t.strb[t.beat];
          checked_beats++;
          if (host_rsp.r.resp != t.resp) begin
            $display("ERROR host R ID %0d addr %h beat %0d: resp %0d expected %0d", id, t.addr,
                     t.beat, host_rsp.r.resp, t.resp);
            errors++;
          end
          if (t.resp == AxiRespOkay) begin
            for (int k = 0; k < 8; k++) begin
              if (lanes[k] && (host_rsp.r.data[k*8+:8] !== t.data[t.beat][k*8+:8])) begin
                $display("ERROR host R ID %0d addr %h beat %0d lane %0d: %h expected %h", id,
                         t.addr, t.beat, k, host_rsp.r.data[k*8+:8], t.data[t.beat][k*8+:8]);
                errors++;
              end
            end
          end
          if (host_rsp.r.last != (t.beat == t.len)) begin
            $display("ERROR host R ID %0d addr %h beat %0d: last %b wrong", id, t.addr, t.beat,
                     host_rsp.r.last);
            errors++;
          end
          t.beat++;
          if (host_rsp.r.last || (t.beat > t.len)) begin
            void'(r_exp[id].pop_front());
            host_outstanding--;
          end
        end
      end
      h_r_ready <= go();
    end
  end

  // ---------------------------------------------------------------------------------------
  // Control-window subordinate (cluster clock): one burst per direction at a time
  // ---------------------------------------------------------------------------------------
  nj_axi_txn ctrl_w;
  nj_axi_txn ctrl_r;
  logic      ctrl_b_pending;

  always @(posedge clk or negedge rst_n) begin : proc_ctrl_write
    if (!rst_n) begin
      c_aw_ready <= 1'b0;
      c_w_ready <= 1'b0;
      c_b_valid <= 1'b0;
      ctrl_w = null;
      ctrl_b_pending = 1'b0;
    end else begin
      if (ctrl_rsp.aw_ready && sub_req[1].aw_valid) begin
        ctrl_w = new();
        ctrl_w.is_write = 1'b1;
        ctrl_w.id = sub_req[1].aw.id;
        ctrl_w.addr = sub_req[1].aw.addr;
        ctrl_w.len = sub_req[1].aw.len;
        ctrl_w.size = sub_req[1].aw.size;
        ctrl_w.burst = sub_req[1].aw.burst;
        ctrl_w.beat = 0;
      end
      if (ctrl_rsp.w_ready && sub_req[1].w_valid && (ctrl_w != null)) begin
        automatic logic [31:0] a = ctrl_w.beat_addr(ctrl_w.beat);
        automatic logic [7:0] lanes = ctrl_w.beat_lanes(ctrl_w.beat) & sub_req[1].w.strb;
        for (int k = 0; k < 8; k++) begin
          if (lanes[k]) ctrl_mem[{a[11:3], 3'(k)}] = sub_req[1].w.data[k*8+:8];
        end
        ctrl_w.beat++;
        if (sub_req[1].w.last) ctrl_b_pending = 1'b1;
      end
      if (ctrl_rsp.b_valid && sub_req[1].b_ready) begin
        c_b_valid <= 1'b0;
        ctrl_w = null;
        ctrl_b_pending = 1'b0;
      end else if (ctrl_b_pending && !ctrl_rsp.b_valid && go()) begin
        c_b_valid <= 1'b1;
        c_b.id <= ctrl_w.id;
        c_b.resp <= AxiRespOkay;
      end
      c_aw_ready <= (ctrl_w == null) && !ctrl_rsp.aw_ready && go();
      c_w_ready <= (ctrl_w != null) && !ctrl_b_pending && go() &&
                            !(ctrl_rsp.w_ready && sub_req[1].w_valid && sub_req[1].w.last);
    end
  end

  always @(posedge clk or negedge rst_n) begin : proc_ctrl_read
    if (!rst_n) begin
      c_ar_ready <= 1'b0;
      c_r_valid <= 1'b0;
      ctrl_r = null;
    end else begin
      if (ctrl_rsp.ar_ready && sub_req[1].ar_valid) begin
        ctrl_r = new();
        ctrl_r.id = sub_req[1].ar.id;
        ctrl_r.addr = sub_req[1].ar.addr;
        ctrl_r.len = sub_req[1].ar.len;
        ctrl_r.size = sub_req[1].ar.size;
        ctrl_r.burst = sub_req[1].ar.burst;
        ctrl_r.beat = 0;
      end
      if (ctrl_rsp.r_valid && sub_req[1].r_ready) begin
        if (ctrl_rsp.r.last) ctrl_r = null;
        else ctrl_r.beat++;
      end
      if ((ctrl_r != null) && (!ctrl_rsp.r_valid || sub_req[1].r_ready) && go()) begin
        automatic logic [31:0] a = ctrl_r.beat_addr(ctrl_r.beat);
        logic [63:0] d;
        for (int k = 0; k < 8; k++) begin
          d[k*8+:8] = ctrl_mem.exists({a[11:3], 3'(k)}) ? ctrl_mem[{a[11:3], 3'(k)}] : 8'h00;
        end
        c_r_valid <= 1'b1;
        c_r.id <= ctrl_r.id;
        c_r.data <= d;
        c_r.resp <= AxiRespOkay;
        c_r.last <= (ctrl_r.beat == ctrl_r.len);
      end else if (ctrl_rsp.r_valid && sub_req[1].r_ready) begin
        c_r_valid <= 1'b0;
      end
      c_ar_ready <= (ctrl_r == null) && !ctrl_rsp.ar_ready && go();
    end
  end

  // ---------------------------------------------------------------------------------------
  // External subordinate (SoC clock, reads only: the L1 refill port reads, nothing writes)
  // ---------------------------------------------------------------------------------------
  nj_axi_txn ext_r_q[$];

  always @(posedge soc_clk or negedge soc_rst_n) begin : proc_ext_read
    if (!soc_rst_n) begin
      ext_rsp <= '0;
      ext_r_q.delete();
    end else begin
      if (ext_rsp.ar_ready && ext_req.ar_valid) begin
        automatic nj_axi_txn t = new();
        t.id = ext_req.ar.id;
        t.addr = ext_req.ar.addr;
        t.len = ext_req.ar.len;
        t.size = ext_req.ar.size;
        t.burst = ext_req.ar.burst;
        t.beat = 0;
        ext_r_q.push_back(t);
      end
      if (ext_rsp.r_valid && ext_req.r_ready) begin
        if (ext_rsp.r.last) void'(ext_r_q.pop_front());
        else ext_r_q[0].beat++;
      end
      if ((ext_r_q.size() > 0) && (!ext_rsp.r_valid || ext_req.r_ready) && go()) begin
        automatic logic [31:0] a = ext_r_q[0].beat_addr(ext_r_q[0].beat);
        logic [63:0] d;
        for (int k = 0; k < 8; k++) d[k*8+:8] = ext_byte({a[31:3], 3'(k)});
        ext_rsp.r_valid <= 1'b1;
        ext_rsp.r.id <= ext_r_q[0].id;
        ext_rsp.r.data <= d;
        ext_rsp.r.resp <= AxiRespOkay;
        ext_rsp.r.last <= (ext_r_q[0].beat == ext_r_q[0].len);
      end else if (ext_rsp.r_valid && ext_req.r_ready) begin
        ext_rsp.r_valid <= 1'b0;
      end
      ext_rsp.ar_ready <= go();
      ext_rsp.aw_ready <= 1'b0;
      ext_rsp.w_ready <= 1'b0;
      ext_rsp.b_valid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Second manager: the refill port reads 4-beat lines from TCDM and external memory
  // ---------------------------------------------------------------------------------------
  nj_axi_txn refill_r_q[$];
  int unsigned refill_lines;
  logic        refill_enable;

  always @(posedge clk or negedge rst_n) begin : proc_refill
    if (!rst_n) begin
      mgr_req[1] <= '0;
      refill_r_q.delete();
    end else begin
      if (mgr_req[1].ar_valid && mgr_rsp[1].ar_ready) begin
        mgr_req[1].ar_valid <= 1'b0;
      end
      if (refill_enable && (!mgr_req[1].ar_valid || mgr_rsp[1].ar_ready) &&
          (refill_r_q.size() < 4) && ($urandom_range(
              99
          ) < 30)) begin
        automatic nj_axi_txn t = new();
        automatic logic in_tcdm = $urandom_range(1);
        t.id = 8'($urandom_range(3));
        t.addr = in_tcdm ? (Base + 32'($urandom_range(RoBytes / 32 - 1)) * 32) :
                 (ExtBase + 32'($urandom_range(1023)) * 32);
        t.len = 3;
        t.size = 3;
        t.burst = AxiBurstIncr;
        t.beat = 0;
        for (int n = 0; n < 4; n++) begin
          logic [63:0] d;
          for (int k = 0; k < 8; k++) begin
            automatic logic [31:0] a = t.addr + 32'(n * 8 + k);
            d[k*8+:8] = in_tcdm ? tcdm_model[a-Base] : ext_byte(a);
          end
          t.data.push_back(d);
        end
        refill_r_q.push_back(t);
        mgr_req[1].ar_valid <= 1'b1;
        mgr_req[1].ar.id <= t.id;
        mgr_req[1].ar.addr <= t.addr;
        mgr_req[1].ar.len <= 8'd3;
        mgr_req[1].ar.size <= 3'd3;
        mgr_req[1].ar.burst <= AxiBurstIncr;
      end
      // Responses of one ID come back in order; different IDs may interleave by burst.
      if (mgr_rsp[1].r_valid && mgr_req[1].r_ready) begin
        automatic int idx = -1;
        for (int i = 0; i < refill_r_q.size(); i++) begin
          if ((idx < 0) && (refill_r_q[i].id == mgr_rsp[1].r.id)) idx = i;
        end
        if (idx < 0) begin
          $display("ERROR refill R with ID %0d and no read outstanding", mgr_rsp[1].r.id);
          errors++;
        end else begin
          automatic nj_axi_txn t = refill_r_q[idx];
          checked_beats++;
          if ((mgr_rsp[1].r.resp != AxiRespOkay) ||
              (mgr_rsp[1].r.data !== t.data[t.beat]) ||
              (mgr_rsp[1].r.last != (t.beat == 3))) begin
            $display("ERROR refill R addr %h beat %0d: %h resp %0d last %b expected %h", t.addr,
                     t.beat, mgr_rsp[1].r.data, mgr_rsp[1].r.resp, mgr_rsp[1].r.last,
                     t.data[t.beat]);
            errors++;
          end
          t.beat++;
          if (t.beat > 3) begin
            refill_r_q.delete(idx);
            refill_lines++;
          end
        end
      end
      mgr_req[1].r_ready <= go();
      mgr_req[1].aw_valid <= 1'b0;
      mgr_req[1].w_valid <= 1'b0;
      mgr_req[1].b_ready <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Transaction generation
  // ---------------------------------------------------------------------------------------
  function automatic bit burst_fits(nj_axi_txn t, logic [31:0] region_base, logic [31:0] off,
                                    logic [31:0] span);
    automatic logic [31:0] total = (t.len + 1) << t.size;
    automatic logic [31:0] aligned_off = (off >> t.size) << t.size;
    automatic logic [31:0] page_off = (region_base + aligned_off) & 32'hfff;
    case (t.burst)
      AxiBurstIncr: return ((aligned_off + total) <= span) && ((page_off + total) <= 32'h1000);
      AxiBurstWrap: return (((off / total) + 1) * total) <= span;
      default: return 1'b1;
    endcase
  endfunction

  // A random legal burst in region region; lo and span bound the offset inside TCDM.
  function automatic nj_axi_txn random_txn(bit is_write, int unsigned region, logic [31:0] lo,
                                           logic [31:0] span);
    automatic nj_axi_txn t = new();
    int unsigned nbytes;
    logic [31:0] off;
    logic [31:0] region_base;
    t.is_write = is_write;
    t.id = 8'($urandom_range(15));
    t.size = $urandom_range(3);
    t.burst = nj_axi_burst_e'($urandom_range(2));
    nbytes = 1 << t.size;
    if (t.burst == AxiBurstWrap) t.len = (2 << $urandom_range(3)) - 1;
    else t.len = $urandom_range(15);
    case (region)
      RegTcdm: region_base = Base + lo;
      RegTcdmOor: region_base = Base + TcdmBytes;
      RegCtrl: region_base = Base + 32'h8_0000;
      RegDma: region_base = Base + 32'h8_1000;
      RegReserved: region_base = Base + 32'h8_2000 + 32'($urandom_range(100)) * 32'h1000;
      default: region_base = 32'h4000_0000 + 32'($urandom_range(1000)) * 32'h1000;
    endcase
    if (region != RegTcdm) span = 32'h1000;
    // Stay inside the region, and inside one 4 KiB page for INCR.
    do begin
      off = 32'($urandom_range(span - 1));
      if ((t.burst == AxiBurstWrap) || ($urandom_range(3) != 0)) off = (off >> t.size) << t.size;
    end while (!burst_fits(
        t, region_base, off, span
    ));
    t.addr = region_base + off;
    t.target = region;
    t.beat = 0;
    case (region)
      RegTcdm, RegCtrl: t.resp = AxiRespOkay;
      RegTcdmOor: t.resp = AxiRespSlverr;
      default: t.resp = AxiRespDecerr;
    endcase
    for (int n = 0; n <= t.len; n++) begin
      automatic logic [31:0] a = t.beat_addr(n);
      automatic logic [7:0] lanes = t.beat_lanes(n);
      if (is_write) begin
        automatic logic [7:0] strb = $urandom_range(4) == 0 ? 8'($urandom) & lanes : lanes;
        automatic logic [63:0] d = {$urandom, $urandom};
        t.data.push_back(d);
        t.strb.push_back(strb);
        // Model update in AW order.
        for (int k = 0; k < 8; k++) begin
          if (strb[k] && (region == RegTcdm)) tcdm_model[{a[31:3], 3'(k)}-Base] = d[k*8+:8];
          if (strb[k] && (region == RegCtrl)) ctrl_model[{a[11:3], 3'(k)}] = d[k*8+:8];
        end
      end else begin
        automatic logic [63:0] d = '0;
        for (int k = 0; k < 8; k++) begin
          if (region == RegTcdm) d[k*8+:8] = tcdm_model[{a[31:3], 3'(k)}-Base];
          if (region == RegCtrl) begin
            d[k*8+:8] = ctrl_model.exists({a[11:3], 3'(k)}) ? ctrl_model[{a[11:3], 3'(k)}] : 8'h00;
          end
        end
        t.data.push_back(d);
        t.strb.push_back(lanes);
      end
    end
    combo_seen[int'(is_write)][int'(t.burst)][t.size]++;
    region_seen[region]++;
    return t;
  endfunction

  task automatic wait_idle();
    automatic int unsigned guard = 0;
    while (((host_outstanding != 0) || (aw_q.size() != 0) || (ar_q.size() != 0)) &&
           (guard < 200000)) begin
      @(posedge soc_clk);
      guard++;
    end
    if (guard >= 200000) begin
      $display("ERROR host transactions did not complete: %0d outstanding", host_outstanding);
      errors++;
    end
  endtask

  // Fill the read-only and read-write TCDM areas with full 64-bit INCR bursts.
  task automatic fill();
    for (logic [31:0] off = 0; off < RwBase + RwBytes; off += 128) begin
      automatic nj_axi_txn t = new();
      t.is_write = 1'b1;
      t.id = 8'(off[10:7]);
      t.addr = Base + off;
      t.len = 15;
      t.size = 3;
      t.burst = AxiBurstIncr;
      t.resp = AxiRespOkay;
      t.beat = 0;
      for (int n = 0; n < 16; n++) begin
        automatic logic [63:0] d = {$urandom, $urandom};
        t.data.push_back(d);
        t.strb.push_back(8'hff);
        for (int k = 0; k < 8; k++) tcdm_model[off+32'(n*8+k)] = d[k*8+:8];
      end
      aw_q.push_back(t);
      host_outstanding++;
    end
    wait_idle();
  endtask

  function automatic int unsigned pick_region();
    automatic int unsigned r = $urandom_range(99);
    if (r < 60) return RegTcdm;
    if (r < 70) return RegCtrl;
    if (r < 78) return RegTcdmOor;
    if (r < 86) return RegDma;
    if (r < 93) return RegReserved;
    return RegOutside;
  endfunction

  // One epoch: writes to one half of the read-write area (and the other regions), reads of
  // the read-only area and the other half; the control window is only read in epochs that
  // do not write it.
  task automatic epoch();
    automatic logic [31:0] half = RwBytes / 2;
    automatic logic flip = $urandom_range(1);
    automatic logic [31:0] wr_lo = RwBase + (flip ? half : 0);
    automatic logic [31:0] rd_lo = RwBase + (flip ? 0 : half);
    automatic logic ctrl_writes = $urandom_range(1);
    automatic int unsigned n = 1 + $urandom_range(7);
    for (int i = 0; i < n; i++) begin
      automatic int unsigned region = pick_region();
      if (region == RegCtrl && !ctrl_writes) region = RegTcdm;
      aw_q.push_back(random_txn(1'b1, region, wr_lo, half));
      host_outstanding++;
    end
    n = 1 + $urandom_range(7);
    for (int i = 0; i < n; i++) begin
      automatic int unsigned region = pick_region();
      nj_axi_txn t;
      if (region == RegCtrl && ctrl_writes) region = RegTcdm;
      if ((region == RegTcdm) && $urandom_range(1)) t = random_txn(1'b0, region, 0, RoBytes);
      else t = random_txn(1'b0, region, rd_lo, half);
      ar_q.push_back(t);
      host_outstanding++;
    end
    wait_idle();
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    soc_rst_n = 1'b0;
    aw_q.delete();
    w_q.delete();
    ar_q.delete();
    for (int i = 0; i < 16; i++) begin
      b_exp[i].delete();
      r_exp[i].delete();
    end
    host_outstanding = 0;
    repeat (5) @(posedge soc_clk);
    rst_n = 1'b1;
    soc_rst_n = 1'b1;
    repeat (5) @(posedge soc_clk);
  endtask

  initial begin : proc_main
    int unsigned seed;
    int unsigned epochs;
    int unsigned missing;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("epochs=%d", epochs)) epochs = 150;
    void'($urandom(seed));
    errors = 0;
    checked_beats = 0;
    refill_lines = 0;
    refill_enable = 1'b0;
    host_outstanding = 0;
    bp_pct = 30;
    h_aw_valid = 1'b0;
    h_w_valid = 1'b0;
    h_ar_valid = 1'b0;
    $display("tb_axi_path: cluster base %h, TCDM %0d bytes, seed %0d", Base, TcdmBytes, seed);
    reset_all();
    fill();
    refill_enable = 1'b1;
    for (int e = 0; e < epochs; e++) begin
      bp_pct = (e % 3 == 0) ? 0 : (e % 3 == 1) ? 30 : 70;
      epoch();
    end
    // Reset under traffic: both domains together with writes and reads open.
    for (int i = 0; i < 6; i++) begin
      aw_q.push_back(random_txn(1'b1, RegTcdm, RwBase, RwBytes));
      ar_q.push_back(random_txn(1'b0, RegTcdm, 0, RoBytes));
    end
    repeat (40) @(posedge soc_clk);
    refill_enable = 1'b0;
    reset_all();
    $display("tb_axi_path: reset under traffic done");
    // The TCDM keeps its contents, but writes cut by the reset leave the read-write area
    // unknown: fill again, then more epochs.
    fill();
    refill_enable = 1'b1;
    for (int e = 0; e < epochs / 3; e++) epoch();
    refill_enable = 1'b0;
    repeat (200) @(posedge clk);
    missing = 0;
    for (int w = 0; w < 2; w++) begin
      for (int b = 0; b < 3; b++) begin
        for (int s = 0; s < 4; s++) begin
          if (combo_seen[w][b][s] == 0) begin
            $display("ERROR burst %0d size %0d %s never generated", b, s, w ? "write" : "read");
            missing++;
          end
        end
      end
    end
    errors += missing;
    $display("tb_axi_path: %0d beats checked, %0d refill lines, regions %0d/%0d/%0d/%0d/%0d/%0d",
             checked_beats, refill_lines, region_seen[0], region_seen[1], region_seen[2],
             region_seen[3], region_seen[4], region_seen[5]);
    if ((checked_beats < 500) || (refill_lines < 20)) begin
      $display("ERROR too little traffic checked");
      errors++;
    end
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin : proc_timeout
    #(20ms);
    $display("TEST FAILED: timeout");
    $fatal(1);
  end

endmodule
