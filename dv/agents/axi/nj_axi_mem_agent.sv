// nj_axi_mem_agent: AXI4 subordinate memory for the cluster's narrow master (m_axi_*) and
// DMA master (d_axi_*), 64, 128 or 512 data bits.
//
// Sparse byte memory (bytes never written read 0, or fill_byte(addr) with cfg.fill, as in
// the model's external memory). Several bursts outstanding per direction
// (cfg.max_outstanding); R bursts return in acceptance order unless cfg.reorder_percent lets
// a ready burst of another ID overtake; B responses in W completion order. W beats are
// accepted before their AW (buffered). Each burst waits a latency drawn from
// [cfg.latency, cfg.latency_max] after its address handshake; in zero-wait mode every ready
// is high and the first R beat follows the AR handshake by one cycle. Random backpressure
// per channel (ready low on AW, W, AR; valid gaps on R, B). Error injection by address range
// per beat: an R beat touching a range gets its response; a B response gets it when any beat
// of the burst touches one, and such beats are not written.
// Watched read (watch()): the first AR handshake at the watched address after the call sets
// watch_ar_seen, the last R beat of that burst sets watch_r_seen (tests time events from them).
// Protocol checks (counted in `errors`, which fail the test): payload stable and valid held
// until ready on AW, W and AR; no 4 KiB crossing of INCR bursts; burst length legal for the
// type and within cfg.max_beats; size within the bus (equal with cfg.full_size); WLAST on
// the last beat only; write strobes only on the byte lanes the beat addresses.
//
// Timing convention: handshakes are evaluated at the falling edge (inputs stable) and take
// effect at the next rising edge, where the agent updates its outputs.
class nj_axi_mem_agent #(
    int unsigned DW = 64,
    int unsigned IW = 8
) extends nj_axi_mem_probe;
  localparam int unsigned Bytes = DW / 8;
  localparam int unsigned WBufBeats = 64;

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

  typedef struct packed {
    bit [DW-1:0] data;
    bit [DW/8-1:0] strb;
    bit last;
  } wbeat_t;

  typedef struct packed {
    bit [IW-1:0] id;
    bit [31:0] addr;
    bit [7:0] len;
    bit [2:0] size;
    bit [1:0] burst;
  } addr_pl_t;

  virtual nj_axi_if #(.DW(DW), .IW(IW)) vif;
  nj_axi_mem_cfg cfg;
  nj_axi_cov cov;
  string name;
  bit [7:0] mem[bit [31:0]];
  burst_t aw_q[$];  // write bursts waiting for data
  wbeat_t w_q[$];  // W beats waiting for their burst
  burst_t b_q[$];  // write bursts waiting for their response
  burst_t r_q[$];  // read bursts
  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned aw_wait = 0;
  int unsigned w_wait = 0;
  int unsigned ar_wait = 0;
  bit b_active = 0;
  bit r_active = 0;
  // Statistics for performance tests: beats and the first and last handshake cycles.
  longint unsigned r_beats = 0;
  longint unsigned w_beats = 0;
  longint unsigned r_first = 0;
  longint unsigned r_last = 0;
  longint unsigned w_first = 0;
  longint unsigned w_last = 0;
  longint unsigned ar_first = 0;
  longint unsigned aw_first = 0;
  longint unsigned ar_count = 0;
  longint unsigned aw_count = 0;
  longint unsigned err_beats = 0;
  // Watched read: address, armed until its AR handshake, then open until its last R beat.
  bit [31:0] watch_addr = '0;
  bit watch_armed = 0;
  bit watch_r_open = 0;
  bit watch_ar_seen = 0;
  bit watch_r_seen = 0;
  // Previous payloads for the stability checks.
  bit aw_pending = 0;
  addr_pl_t aw_prev;
  bit ar_pending = 0;
  addr_pl_t ar_prev;
  bit w_pending = 0;
  wbeat_t w_prev;
  // Records of the probe (nj_axi_mem_probe, for the rest of the bench): per burst address
  // the cycles of its last address handshake and of its answer (R last beat, B; no entry
  // while unanswered), the W beats since the mark and the requests open at the mark.
  longint unsigned ar_at[bit [31:0]];
  longint unsigned r_at[bit [31:0]];
  longint unsigned aw_at[bit [31:0]];
  longint unsigned b_at[bit [31:0]];
  longint unsigned mark_at = NoCycle;
  longint unsigned w_strb_since_mark = 0;
  longint unsigned w_zero_since_mark = 0;
  longint unsigned mark_rd_open = 0;
  longint unsigned mark_wr_open = 0;
  longint unsigned mark_w_owed = 0;
  longint unsigned mark_w_waiting = 0;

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

  function bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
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

  // Byte lanes beat n addresses: [lo, hi] inside the data bus.
  function void beat_lanes(burst_t b, int unsigned n, output int unsigned lo,
                           output int unsigned hi);
    bit [31:0] a;
    bit [31:0] nbytes;
    a = beat_addr(b, n);
    nbytes = 32'(1) << b.size;
    lo = a % Bytes;
    hi = ((a / nbytes) * nbytes) % Bytes + nbytes - 1;
  endfunction

  function bit [1:0] beat_resp(burst_t b, int unsigned n);
    int unsigned lo;
    int unsigned hi;
    beat_lanes(b, n, lo, hi);
    return cfg.resp_for((beat_addr(b, n) & ~(Bytes - 1)) + lo, hi - lo + 1);
  endfunction

  function bit [7:0] read_byte(bit [31:0] a);
    if (mem.exists(a)) return mem[a];
    return cfg.fill ? nj_axi_mem_cfg::fill_byte(a) : 8'h00;
  endfunction

  function bit [DW-1:0] read_word(bit [31:0] addr);
    bit [DW-1:0] d;
    bit [31:0] base;
    base = addr & ~(Bytes - 1);
    d = '0;
    for (int unsigned i = 0; i < Bytes; i++) d[8*i+:8] = read_byte(base + i);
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
    string dir;
    dir = is_write ? "AW" : "AR";
    if (b.burst == 1) begin
      last = b.addr + ((b.len + 1) << b.size) - (b.addr % (32'(1) << b.size)) - 1;
      if ((last >> 12) != (b.addr >> 12)) begin
        error($sformatf("%s burst at 0x%08h len %0d crosses 4 KiB", dir, b.addr, b.len));
      end
      if (((last + 1) & 32'hfff) == 0) cov.boundary_4k();
    end
    if (b.burst == 2 && !(b.len inside {1, 3, 7, 15}))
      error({dir, " WRAP burst with illegal length"});
    if (b.burst == 0 && b.len > 15) error({dir, " FIXED burst longer than 16 beats"});
    if (b.len + 1 > cfg.max_beats) begin
      error($sformatf("%s burst of %0d beats, limit %0d", dir, b.len + 1, cfg.max_beats));
    end
    if (b.burst == 3) error({dir, " reserved burst type"});
    if ((32'(1) << b.size) > Bytes) error({dir, " burst size wider than the data bus"});
    if (cfg.full_size && (32'(1) << b.size) != Bytes) error({dir, " burst narrower than the bus"});
  endfunction

  function burst_t new_burst(addr_pl_t p, bit is_write);
    burst_t b;
    b.id = p.id;
    b.addr = p.addr;
    b.len = p.len;
    b.size = p.size;
    b.burst = p.burst;
    b.beat = 0;
    b.resp = 2'b00;
    for (int unsigned n = 0; n <= b.len; n++) begin
      bit [1:0] r;
      r = beat_resp(b, n);
      if (r == 2'b11 || b.resp == 2'b00) b.resp = r;
    end
    b.ready_at = cycle + cfg.draw_latency();
    check_burst(b, is_write);
    return b;
  endfunction

  // Applies buffered W beats to their bursts (in order).
  function void apply_w();
    burst_t b;
    wbeat_t w;
    int unsigned lo;
    int unsigned hi;
    while (aw_q.size() > 0 && w_q.size() > 0) begin
      w = w_q.pop_front();
      beat_lanes(aw_q[0], aw_q[0].beat, lo, hi);
      for (int unsigned i = 0; i < Bytes; i++) begin
        if (w.strb[i] && (i < lo || i > hi)) begin
          error($sformatf(
                "W strobe on lane %0d outside the beat's lanes %0d..%0d (AW 0x%08h beat %0d)",
                i,
                lo,
                hi,
                aw_q[0].addr,
                aw_q[0].beat
                ));
          break;
        end
      end
      if (beat_resp(aw_q[0], aw_q[0].beat) == 2'b00) begin
        write_word(beat_addr(aw_q[0], aw_q[0].beat), w.data, w.strb);
      end
      if (w.last != (aw_q[0].beat == aw_q[0].len)) error("wlast on the wrong beat");
      if (aw_q[0].beat == aw_q[0].len) begin
        b = aw_q.pop_front();
        if (b.ready_at < cycle + 1) b.ready_at = cycle + 1;
        b_q.push_back(b);
      end else begin
        aw_q[0].beat++;
      end
    end
  endfunction

  function void clear();
    aw_q.delete();
    w_q.delete();
    b_q.delete();
    r_q.delete();
    b_active = 0;
    r_active = 0;
    aw_pending = 0;
    ar_pending = 0;
    w_pending = 0;
    ar_at.delete();
    r_at.delete();
    aw_at.delete();
    b_at.delete();
    mark_at = NoCycle;
  endfunction

  function string probe_name();
    return name;
  endfunction

  // The cluster's SoC-side system reset has asserted (ndmreset): W beats are counted from
  // here, and the requests open now are kept.
  function void mark();
    mark_at = cycle;
    w_strb_since_mark = 0;
    w_zero_since_mark = 0;
    mark_rd_open = r_q.size();
    mark_wr_open = aw_q.size() + b_q.size();
    mark_w_owed = aw_q.size();
    mark_w_waiting = longint'(w_pending);
  endfunction

  function longint unsigned query(int unsigned item, bit [31:0] addr);
    case (item)
      QArCycle: return ar_at.exists(addr) ? ar_at[addr] : NoCycle;
      QRCycle: return r_at.exists(addr) ? r_at[addr] : NoCycle;
      QAwCycle: return aw_at.exists(addr) ? aw_at[addr] : NoCycle;
      QBCycle: return b_at.exists(addr) ? b_at[addr] : NoCycle;
      QNow: return cycle;
      QOpen: return r_q.size() + aw_q.size() + b_q.size();
      QWStrbSinceMark: return w_strb_since_mark;
      QWZeroSinceMark: return w_zero_since_mark;
      QWord: begin
        bit [31:0] w;
        for (int unsigned i = 0; i < 4; i++) w[8*i+:8] = read_byte(addr + i);
        return 64'(w);
      end
      QMarkCycle: return mark_at;
      QMarkRdOpen: return mark_rd_open;
      QMarkWrOpen: return mark_wr_open;
      QMarkWOwed: return mark_w_owed;
      QMarkWWaiting: return mark_w_waiting;
      default: return NoCycle;
    endcase
  endfunction

  // Falling edge: evaluate the handshakes of this cycle.
  task automatic sample ();
    addr_pl_t p;
    wbeat_t w;
    if (!vif.rst_n) begin
      clear();
      return;
    end
    // AW
    p = '{vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst};
    if (aw_pending && !vif.awvalid) error("AWVALID dropped before AWREADY");
    if (vif.awvalid && aw_pending && p != aw_prev) error("AW payload changed while valid waited");
    if (vif.awvalid && vif.awready) begin
      aw_q.push_back(new_burst(p, 1));
      aw_at[p.addr] = cycle;
      b_at.delete(p.addr);
      if (aw_count == 0) aw_first = cycle;
      aw_count++;
      cov.burst(1, p.len, p.size, p.burst);
      cov.stall(0, aw_wait);
      cov.outstanding(1, aw_q.size() + b_q.size());
      aw_wait = 0;
      aw_pending = 0;
    end else if (vif.awvalid) begin
      aw_wait++;
      aw_pending = 1;
      aw_prev = p;
    end else begin
      aw_pending = 0;
    end
    // W
    w = '{vif.wdata, vif.wstrb, vif.wlast};
    if (w_pending && !vif.wvalid) error("WVALID dropped before WREADY");
    if (vif.wvalid && w_pending && w != w_prev) error("W payload changed while valid waited");
    if (vif.wvalid && vif.wready) begin
      w_q.push_back(w);
      if (mark_at != NoCycle && w.strb != '0) w_strb_since_mark++;
      if (mark_at != NoCycle && w.strb == '0) w_zero_since_mark++;
      if (w_beats == 0) w_first = cycle;
      w_last = cycle;
      w_beats++;
      cov.stall(1, w_wait);
      w_wait = 0;
      w_pending = 0;
    end else if (vif.wvalid) begin
      w_wait++;
      w_pending = 1;
      w_prev = w;
    end else begin
      w_pending = 0;
    end
    apply_w();
    // B
    if (vif.bvalid && vif.bready) begin
      burst_t b;
      b = b_q.pop_front();
      b_at[b.addr] = cycle;
      cov.resp(1, b.resp);
      b_active = 0;
    end
    // AR
    p = '{vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst};
    if (ar_pending && !vif.arvalid) error("ARVALID dropped before ARREADY");
    if (vif.arvalid && ar_pending && p != ar_prev) error("AR payload changed while valid waited");
    if (vif.arvalid && vif.arready) begin
      r_q.push_back(new_burst(p, 0));
      if (watch_armed && p.addr == watch_addr) begin
        watch_armed = 0;
        watch_ar_seen = 1;
        watch_r_open = 1;
      end
      ar_at[p.addr] = cycle;
      r_at.delete(p.addr);
      if (ar_count == 0) ar_first = cycle;
      ar_count++;
      cov.burst(0, p.len, p.size, p.burst);
      cov.stall(2, ar_wait);
      cov.outstanding(0, r_q.size());
      ar_wait = 0;
      ar_pending = 0;
    end else if (vif.arvalid) begin
      ar_wait++;
      ar_pending = 1;
      ar_prev = p;
    end else begin
      ar_pending = 0;
    end
    // R
    if (vif.rvalid && vif.rready) begin
      if (r_beats == 0) r_first = cycle;
      r_last = cycle;
      r_beats++;
      if (vif.rresp != 2'b00) err_beats++;
      if (r_q[0].beat == r_q[0].len) begin
        burst_t b;
        b = r_q.pop_front();
        r_at[b.addr] = cycle;
        cov.resp(0, b.resp);
        if (watch_r_open && b.addr == watch_addr) begin
          watch_r_open = 0;
          watch_r_seen = 1;
        end
      end else begin
        r_q[0].beat++;
      end
      r_active = 0;
    end
  endtask

  // Moves a ready R burst of an ID no older burst uses to the front (AXI4 allows reordering
  // between IDs, never within one).
  function void maybe_reorder();
    if (r_q.size() < 2 || r_q[0].beat != 0 || !chance(cfg.reorder_percent)) return;
    for (int i = 1; i < r_q.size(); i++) begin
      bit clash = 0;
      for (int j = 0; j < i; j++) if (r_q[j].id == r_q[i].id) clash = 1;
      if (!clash && r_q[i].ready_at <= cycle) begin
        burst_t b;
        b = r_q[i];
        r_q.delete(i);
        r_q.push_front(b);
        return;
      end
    end
  endfunction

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
    vif.awready <= (aw_q.size() + b_q.size() < cfg.max_outstanding) && !chance(cfg.bp_aw);
    vif.wready <= (w_q.size() < WBufBeats) && !chance(cfg.bp_w);
    vif.arready <= (r_q.size() < cfg.max_outstanding) && !chance(cfg.bp_ar);
    // B: once valid, held until the handshake.
    if (!b_active && b_q.size() > 0 && b_q[0].ready_at <= cycle && !chance(cfg.bp_b)) begin
      b_active = 1;
    end
    vif.bvalid <= b_active;
    if (b_q.size() > 0) begin
      vif.bid <= b_q[0].id;
      vif.bresp <= b_q[0].resp;
    end
    // R
    if (!r_active) maybe_reorder();
    if (!r_active && r_q.size() > 0 && r_q[0].ready_at <= cycle && !chance(cfg.bp_r)) begin
      r_active = 1;
    end
    vif.rvalid <= r_active;
    if (r_q.size() > 0) begin
      bit [1:0] resp;
      resp = beat_resp(r_q[0], r_q[0].beat);
      vif.rid <= r_q[0].id;
      vif.rresp <= resp;
      vif.rlast <= (r_q[0].beat == r_q[0].len);
      vif.rdata <= (resp == 2'b00) ? read_word(beat_addr(r_q[0], r_q[0].beat)) : '0;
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
    return aw_q.size() + w_q.size() + b_q.size() + r_q.size();
  endfunction

  // Watches the next read burst at addr (its AR handshake and its last R beat).
  function void watch(bit [31:0] addr);
    watch_addr = addr;
    watch_armed = 1;
    watch_r_open = 0;
    watch_ar_seen = 0;
    watch_r_seen = 0;
  endfunction

  // Clears the statistics (performance tests measure from here).
  function void stats_clear();
    r_beats = 0;
    w_beats = 0;
    ar_count = 0;
    aw_count = 0;
  endfunction
endclass
