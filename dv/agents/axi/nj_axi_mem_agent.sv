// nj_axi_mem_agent: AXI4 subordinate memory for the cluster's narrow master (m_axi_*) and
// DMA master (d_axi_*).
//
// Sparse byte memory (unwritten bytes read 0, as in the model's external memory). Several
// bursts outstanding per direction (cfg.max_outstanding); R bursts are returned in
// acceptance order, B responses in W completion order (legal for every ID mix). Every
// response waits cfg.latency cycles after its address handshake. Random backpressure: ready
// low on AW, W and AR and gaps in R and B valid with cfg.bp_percent each cycle. Bursts that
// touch a configured range get SLVERR or DECERR on every beat (writes there are dropped).
// Protocol checks: payload stable while valid waits, no 4 KiB crossing of INCR bursts,
// wlast on the last beat only, no WRAP with a length other than 2, 4, 8 or 16.
//
// Timing convention: handshakes are evaluated at the falling edge (inputs stable) and take
// effect at the next rising edge, where the agent updates its outputs.
class nj_axi_mem_agent #(
    int unsigned DW = 64,
    int unsigned IW = 8
);
  localparam int unsigned Bytes = DW / 8;

  typedef struct {
    bit [IW-1:0] id;
    bit [31:0] addr;
    int unsigned len;
    int unsigned size;
    int unsigned burst;
    int unsigned beat;
    bit [1:0] resp;
    longint unsigned ready_at;
  } burst_t;

  virtual nj_axi_if #(.DW(DW), .IW(IW)) vif;
  nj_axi_mem_cfg cfg;
  nj_axi_cov cov;
  string name;
  bit [7:0] mem[bit [31:0]];
  burst_t aw_q[$];  // write bursts waiting for data
  burst_t b_q[$];  // write bursts waiting for their response
  burst_t r_q[$];  // read bursts
  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned aw_wait = 0;
  int unsigned w_wait = 0;
  int unsigned ar_wait = 0;
  bit b_active = 0;
  bit r_active = 0;
  // Previous payloads for the stability checks.
  bit aw_pending = 0;
  bit [31:0] aw_prev_addr;
  bit [7:0] aw_prev_len;
  bit ar_pending = 0;
  bit [31:0] ar_prev_addr;
  bit [7:0] ar_prev_len;

  function new(
  string name,
  virtual nj_axi_if #(
      .DW(DW),
      .IW(IW)
  ) vif);
    this.name = name;
    this.vif = vif;
    cfg = new(name);
    cfg.from_plusargs();
    cov = new(name);
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 10) $display("%s ERROR: %s (cycle %0d)", name, msg, cycle);
  endfunction

  function bit backpressure();
    return ($urandom_range(99) < cfg.bp_percent);
  endfunction

  // Byte address of beat n of a burst (AXI4 address arithmetic).
  function bit [31:0] beat_addr(burst_t b, int unsigned n);
    bit [31:0] nbytes;
    bit [31:0] aligned;
    bit [31:0] wrap_size;
    bit [31:0] lower;
    bit [31:0] a;
    nbytes = 32'(1) << b.size;
    aligned = (b.addr / nbytes) * nbytes;
    if (b.burst == 0) return b.addr;
    if (n == 0) return b.addr;
    a = aligned + n * nbytes;
    if (b.burst == 2) begin
      wrap_size = nbytes * (b.len + 1);
      lower = (b.addr / wrap_size) * wrap_size;
      if (a >= lower + wrap_size) a = a - wrap_size;
    end
    return a;
  endfunction

  function bit [DW-1:0] read_word(bit [31:0] addr);
    bit [DW-1:0] d;
    bit [31:0] base;
    base = addr & ~(Bytes - 1);
    d = '0;
    for (int unsigned i = 0; i < Bytes; i++) begin
      if (mem.exists(base + i)) d[8*i+:8] = mem[base+i];
    end
    return d;
  endfunction

  function void write_word(bit [31:0] addr, bit [DW-1:0] data, bit [DW/8-1:0] strb);
    bit [31:0] base;
    base = addr & ~(Bytes - 1);
    for (int unsigned i = 0; i < Bytes; i++) begin
      if (strb[i]) mem[base+i] = data[8*i+:8];
    end
  endfunction

  function void check_burst(burst_t b, bit is_write);
    bit [31:0] last;
    if (b.burst == 1) begin
      last = b.addr + ((b.len + 1) << b.size) - 1;
      if ((last >> 12) != (b.addr >> 12)) begin
        error($sformatf(
              "%s burst at 0x%08h len %0d crosses 4 KiB", is_write ? "AW" : "AR", b.addr, b.len));
      end
      if (((last + 1) & 32'hfff) == 0) cov.boundary_4k();
    end
    if (b.burst == 2 && !(b.len inside {1, 3, 7, 15})) error("WRAP burst with illegal length");
    if (b.burst == 3) error("reserved burst type");
    if ((32'(1) << b.size) > Bytes) error("burst size wider than the data bus");
  endfunction

  // Falling edge: evaluate the handshakes of this cycle.
  task automatic sample ();
    burst_t b;
    if (!vif.rst_n) begin
      aw_q.delete();
      b_q.delete();
      r_q.delete();
      b_active = 0;
      r_active = 0;
      aw_pending = 0;
      ar_pending = 0;
      return;
    end
    // AW
    if (vif.awvalid && aw_pending && (vif.awaddr != aw_prev_addr || vif.awlen != aw_prev_len)) begin
      error("AW payload changed while valid waited");
    end
    if (vif.awvalid && vif.awready) begin
      b.id = vif.awid;
      b.addr = vif.awaddr;
      b.len = vif.awlen;
      b.size = vif.awsize;
      b.burst = vif.awburst;
      b.beat = 0;
      b.resp = cfg.resp_for(vif.awaddr, (vif.awlen + 1) << vif.awsize);
      b.ready_at = cycle + cfg.latency;
      check_burst(b, 1);
      aw_q.push_back(b);
      cov.burst(1, b.len, b.size, b.burst);
      cov.stall(0, aw_wait);
      cov.outstanding(1, aw_q.size() + b_q.size());
      aw_wait = 0;
      aw_pending = 0;
    end else if (vif.awvalid) begin
      aw_wait++;
      aw_pending = 1;
      aw_prev_addr = vif.awaddr;
      aw_prev_len = vif.awlen;
    end
    // W
    if (vif.wvalid && vif.wready) begin
      if (aw_q.size() == 0) begin
        error("W beat without a write burst");
      end else begin
        if (aw_q[0].resp == 2'b00) begin
          write_word(beat_addr(aw_q[0], aw_q[0].beat), vif.wdata, vif.wstrb);
        end
        if (vif.wlast != (aw_q[0].beat == aw_q[0].len)) error("wlast on the wrong beat");
        cov.stall(1, w_wait);
        w_wait = 0;
        if (aw_q[0].beat == aw_q[0].len) begin
          b = aw_q.pop_front();
          if (b.ready_at < cycle + 1) b.ready_at = cycle + 1;
          b_q.push_back(b);
        end else begin
          aw_q[0].beat++;
        end
      end
    end else if (vif.wvalid) begin
      w_wait++;
    end
    // B
    if (vif.bvalid && vif.bready) begin
      b = b_q.pop_front();
      cov.resp(1, b.resp);
      b_active = 0;
    end
    // AR
    if (vif.arvalid && ar_pending && (vif.araddr != ar_prev_addr || vif.arlen != ar_prev_len)) begin
      error("AR payload changed while valid waited");
    end
    if (vif.arvalid && vif.arready) begin
      b.id = vif.arid;
      b.addr = vif.araddr;
      b.len = vif.arlen;
      b.size = vif.arsize;
      b.burst = vif.arburst;
      b.beat = 0;
      b.resp = cfg.resp_for(vif.araddr, (vif.arlen + 1) << vif.arsize);
      b.ready_at = cycle + cfg.latency;
      check_burst(b, 0);
      r_q.push_back(b);
      cov.burst(0, b.len, b.size, b.burst);
      cov.stall(2, ar_wait);
      cov.outstanding(0, r_q.size());
      ar_wait = 0;
      ar_pending = 0;
    end else if (vif.arvalid) begin
      ar_wait++;
      ar_pending = 1;
      ar_prev_addr = vif.araddr;
      ar_prev_len = vif.arlen;
    end
    // R
    if (vif.rvalid && vif.rready) begin
      if (r_q[0].beat == r_q[0].len) begin
        b = r_q.pop_front();
        cov.resp(0, b.resp);
      end else begin
        r_q[0].beat++;
      end
      r_active = 0;
    end
  endtask

  // Rising edge: drive the outputs for the next cycle.
  task automatic drive();
    if (!vif.rst_n) begin
      vif.awready <= 1'b0;
      vif.wready <= 1'b0;
      vif.bvalid <= 1'b0;
      vif.arready <= 1'b0;
      vif.rvalid <= 1'b0;
      return;
    end
    vif.awready <= (aw_q.size() + b_q.size() < cfg.max_outstanding) && !backpressure();
    vif.wready <= (aw_q.size() > 0) && !backpressure();
    vif.arready <= (r_q.size() < cfg.max_outstanding) && !backpressure();
    // B: once valid, held until the handshake.
    if (!b_active && b_q.size() > 0 && b_q[0].ready_at <= cycle && !backpressure()) begin
      b_active = 1;
    end
    vif.bvalid <= b_active;
    if (b_q.size() > 0) begin
      vif.bid <= b_q[0].id;
      vif.bresp <= b_q[0].resp;
    end
    // R
    if (!r_active && r_q.size() > 0 && r_q[0].ready_at <= cycle && !backpressure()) begin
      r_active = 1;
    end
    vif.rvalid <= r_active;
    if (r_q.size() > 0) begin
      vif.rid <= r_q[0].id;
      vif.rresp <= r_q[0].resp;
      vif.rlast <= (r_q[0].beat == r_q[0].len);
      vif.rdata <= (r_q[0].resp == 2'b00) ? read_word(beat_addr(r_q[0], r_q[0].beat)) : '0;
    end
  endtask

  task automatic run();
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.bvalid <= 1'b0;
    vif.arready <= 1'b0;
    vif.rvalid <= 1'b0;
    vif.bid <= '0;
    vif.bresp <= '0;
    vif.rid <= '0;
    vif.rresp <= '0;
    vif.rlast <= 1'b0;
    vif.rdata <= '0;
    forever begin
      @(negedge vif.clk);
      sample ();
      @(posedge vif.clk);
      cycle++;
      drive();
    end
  endtask

  // Outstanding work at the end of the test.
  function int unsigned busy();
    return aw_q.size() + b_q.size() + r_q.size();
  endfunction
endclass
