// Bench tasks: port drivers (host AXI, hart peripheral ports), register access by staging
// set, reset, memory initialization and the reset-state check.

function automatic void bfm_idle();
  axi_req = '0;
  axi_req.b_ready = 1'b1;
  axi_req.r_ready = 1'b1;
  periph_req_valid = '0;
  periph_req = '0;
endfunction

// One 32-bit host access to the DMA window (single-beat INCR, strobes of the addressed half).
task automatic host_access(bit we, logic [11:0] off, logic [31:0] wdata,
                           output logic [31:0] rdata, output logic [1:0] resp);
  logic [31:0] a;
  logic [AxiIdWidth-1:0] id;
  bit aw_done = 1'b0;
  bit w_done = 1'b0;
  a = Win + {20'h0, off};
  id = AxiIdWidth'($urandom);
  while (host_busy) @(negedge clk);
  host_busy = 1'b1;
  host_pending++;
  @(negedge clk);
  repeat ($urandom_range(2)) @(negedge clk);
  if (we) begin
    axi_req.aw = '0;
    axi_req.aw.id = id;
    axi_req.aw.addr = a;
    axi_req.aw.size = 3'd2;
    axi_req.aw.burst = AxiBurstIncr;
    axi_req.aw_valid = 1'b1;
    axi_req.w = '0;
    axi_req.w.data = {2{wdata}};
    axi_req.w.strb = a[2] ? 8'hf0 : 8'h0f;
    axi_req.w.last = 1'b1;
    axi_req.w_valid = 1'b1;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (axi_req.aw_valid && axi_rsp.aw_ready) aw_done = 1'b1;
      if (axi_req.w_valid && axi_rsp.w_ready) w_done = 1'b1;
      @(negedge clk);
      if (aw_done) axi_req.aw_valid = 1'b0;
      if (w_done) axi_req.w_valid = 1'b0;
    end
    do @(posedge clk); while (!axi_rsp.b_valid);
    resp = axi_rsp.b.resp;
    rdata = '0;
    if (axi_rsp.b.id != id) fail("host port: B with the wrong ID");
  end else begin
    axi_req.ar = '0;
    axi_req.ar.id = id;
    axi_req.ar.addr = a;
    axi_req.ar.size = 3'd2;
    axi_req.ar.burst = AxiBurstIncr;
    axi_req.ar_valid = 1'b1;
    do @(posedge clk); while (!axi_rsp.ar_ready);
    @(negedge clk);
    axi_req.ar_valid = 1'b0;
    do @(posedge clk); while (!axi_rsp.r_valid);
    resp = axi_rsp.r.resp;
    rdata = a[2] ? axi_rsp.r.data[63:32] : axi_rsp.r.data[31:0];
    if (axi_rsp.r.id != id) fail("host port: R with the wrong ID");
    if (!axi_rsp.r.last) fail("host port: single-beat read without last");
  end
  @(negedge clk);
  host_pending--;
  host_busy = 1'b0;
endtask

// One access on hart h's peripheral port.
task automatic hart_access(int unsigned h, bit we, logic [11:0] off, logic [31:0] wdata,
                           output logic [31:0] rdata, output bit err);
  @(negedge clk);
  repeat ($urandom_range(2)) @(negedge clk);
  periph_req_valid[h] = 1'b1;
  periph_req[h].addr = Win + {20'h0, off};
  periph_req[h].we = we;
  periph_req[h].be = 4'hf;
  periph_req[h].wdata = wdata;
  do @(posedge clk); while (!periph_req_ready[h]);
  hart_pending[h]++;
  @(negedge clk);
  periph_req_valid[h] = 1'b0;
  periph_req[h] = '0;
  do @(posedge clk); while (!periph_rsp[h].valid);
  rdata = periph_rsp[h].rdata;
  err = periph_rsp[h].err;
  @(negedge clk);
  hart_pending[h]--;
endtask

// Register access through port `port` (hart index, or HostSet for the host): posts the
// access to the port's server process (one per port, in tb_dma) and waits for it. Keeping
// the port drivers in one process per port keeps the simulation model small.
task automatic reg_access(int unsigned port, bit we, logic [11:0] off, logic [31:0] wdata,
                          output logic [31:0] rdata, output bit err);
  while (srv_busy[port]) @(negedge clk);
  srv_busy[port] = 1'b1;
  srv_we[port] = we;
  srv_off[port] = off;
  srv_wdata[port] = wdata;
  srv_done[port] = 1'b0;
  srv_req[port] = 1'b1;
  while (!srv_done[port]) @(negedge clk);
  rdata = srv_rdata[port];
  err = srv_err[port];
  srv_req[port] = 1'b0;
  srv_busy[port] = 1'b0;
endtask

task automatic reg_wr(int unsigned port, logic [11:0] off, logic [31:0] v);
  logic [31:0] r;
  bit err;
  reg_access(port, 1'b1, off, v, r, err);
  if (err) fail($sformatf("port %0d: error response writing 0x%03h", port, off));
endtask

task automatic reg_rd(int unsigned port, logic [11:0] off, output logic [31:0] v);
  bit err;
  reg_access(port, 1'b0, off, '0, v, err);
  if (err) fail($sformatf("port %0d: error response reading 0x%03h", port, off));
endtask

function automatic logic [11:0] set_reg(int unsigned set, logic [11:0] off);
  return 12'(set * 'h40) + off;
endfunction

task automatic stage(int unsigned port, int unsigned set, desc_t d);
  reg_wr(port, set_reg(set, RSrc), d.src);
  reg_wr(port, set_reg(set, RDst), d.dst);
  reg_wr(port, set_reg(set, RLen), d.len);
  reg_wr(port, set_reg(set, RReps1), d.reps1);
  reg_wr(port, set_reg(set, RSs1), d.ss1);
  reg_wr(port, set_reg(set, RDs1), d.ds1);
  reg_wr(port, set_reg(set, RReps2), d.reps2);
  reg_wr(port, set_reg(set, RSs2), d.ss2);
  reg_wr(port, set_reg(set, RDs2), d.ds2);
endtask

// Stages in the port's own set and launches; returns the launch read's value.
task automatic launch(int unsigned port, desc_t d, output logic [31:0] ret);
  stage(port, port, d);
  reg_rd(port, set_reg(port, RLaunch), ret);
  if (!ret[31]) launches_returned++;
endtask

function automatic desc_t desc(logic [31:0] dst, logic [31:0] src, logic [31:0] len,
                               logic [31:0] reps1 = 1, logic [31:0] ss1 = 0,
                               logic [31:0] ds1 = 0, logic [31:0] reps2 = 1,
                               logic [31:0] ss2 = 0, logic [31:0] ds2 = 0);
  desc_t d;
  d.src = src;
  d.dst = dst;
  d.len = len;
  d.reps1 = reps1;
  d.ss1 = ss1;
  d.ds1 = ds1;
  d.reps2 = reps2;
  d.ss2 = ss2;
  d.ds2 = ds2;
  return d;
endfunction

// Random TCDM contents, in the TCDM model and the reference.
function automatic void init_memories();
  for (int unsigned i = 0; i < TcdmBytes; i++) begin
    logic [7:0] v;
    v = 8'($urandom);
    u_tcdm.mem[i] = v;
    rm.tcdm[i] = v;
    rm.tcdm_known[i] = 1'b1;
  end
endfunction

// Both resets for n cluster cycles (asserted asynchronously, released in their domain).
task automatic reset_dut(int unsigned n);
  in_reset = 1'b1;
  #(333);
  rst_n = 1'b0;
  soc_rst_n = 1'b0;
  bfm_idle();
  repeat (n) @(negedge clk);
  check_in_reset();
  rst_n = 1'b1;
  @(negedge soc_clk);
  soc_rst_n = 1'b1;
  repeat (4) @(negedge clk);
  in_reset = 1'b0;
  next_seq = 16'h0;
  for (int s = 0; s < 9; s++) begin
    set_irq_want[s] = 2'b00;
    set_irq_en[s] = 2'b00;
  end
  done_pulses = 0;
  err_pulses = 0;
  want_done = 0;
  want_err = 0;
  rd_beat_evts = 0;
  wr_beat_evts = 0;
  agent.r_beats = 0;
  agent.w_beats = 0;
endtask

// Staging set s has storage: a set of one of the configuration's harts, or the host's set.
function automatic bit set_present(int unsigned s);
  return (s < NumHarts) || (s == HostSet);
endfunction

function automatic string stage_reg_name(logic [11:0] off);
  case (off)
    RSrc: return "SRC";
    RDst: return "DST";
    RLen: return "LEN";
    RReps1: return "REPS1";
    RSs1: return "SRC_STRIDE1";
    RDs1: return "DST_STRIDE1";
    RReps2: return "REPS2";
    RSs2: return "SRC_STRIDE2";
    RDs2: return "DST_STRIDE2";
    RIrqEn: return "IRQ_ENABLE";
    RIrqSt: return "IRQ_STATUS";
    RIrqClr: return "IRQ_CLEAR";
    RLaunch: return "LAUNCH";
    RLastId: return "LAST_ID";
    default: return $sformatf("offset 0x%02h", off);
  endcase
endfunction

// Reset value of a staging register of a present set (DMA chapter, register map): REPS1 and
// REPS2 are 1, every other register 0 (IRQ_STATUS: no transfer has completed since the
// reset; IRQ_CLEAR reads as zero). A set without storage reads 0 throughout.
function automatic logic [31:0] stage_reset_value(logic [11:0] off);
  return (off == RReps1 || off == RReps2) ? 32'h1 : 32'h0;
endfunction

// Bits of a written value that a present set holds (field widths of the register map).
function automatic logic [31:0] stage_field_mask(logic [11:0] off);
  case (off)
    RReps1, RReps2: return 32'h0000_ffff;
    RIrqEn: return 32'h0000_0003;
    default: return 32'hffff_ffff;
  endcase
endfunction

// Both resets asserted: the registered interrupt levels are low (asynchronous reset).
task automatic check_in_reset();
  if (hart_irq != '0) fail($sformatf("hart_irq_o 0x%0h while reset is asserted", hart_irq));
endtask

// Reset values of the DMA chapter: the global registers, every register but LAUNCH (a read
// launches) of all nine staging sets, and every XFER_STATUS entry. With every_set low (the
// power-on check of the tests other than reset) only REPS1, REPS2 and IRQ_STATUS of sets 0,
// 4 and 8 and XFER_STATUS[0] are read, which keeps those tests' cycles and random sequences.
task automatic check_reset_state(bit every_set = 1'b1);
  logic [31:0] v;
  if (!idle) fail("idle_o low after reset");
  if (hart_irq != '0) fail("hart_irq_o high after reset");
  reg_rd(HostSet, RNextId, v);
  if (v[15:0] != 16'h0) fail($sformatf("NEXT_ID 0x%0h after reset", v));
  reg_rd(HostSet, RDoneId, v);
  if (v[15:0] != 16'hffff) fail($sformatf("DONE_ID 0x%0h after reset, not 0xFFFF", v));
  reg_rd(HostSet, RStatus, v);
  if (v[9:0] != 10'h0) fail($sformatf("STATUS 0x%0h after reset", v));
  reg_rd(HostSet, RInfo, v);
  if (v[7:0] != Lanes || v[15:8] != QueueDepth || v[23:16] != Cfg.DmaMaxReads ||
      v[31:24] != Cfg.DmaMaxWrites) begin
    fail($sformatf("INFO 0x%08h does not match the configuration", v));
  end
  reg_rd(HostSet, RWidth, v);
  if (v[15:0] != DW) fail($sformatf("DATA_WIDTH %0d, configuration %0d", v[15:0], DW));
  for (int unsigned s = 0; s < 9; s++) begin
    if (!every_set && s % 4 != 0) continue;
    for (int unsigned off = 0; off <= RLastId; off += 4) begin
      logic [31:0] want;
      if (off == RLaunch) continue;
      if (!every_set && off != RReps1 && off != RReps2 && off != RIrqSt) continue;
      // A set of a hart the configuration lacks has no storage and reads 0.
      want = set_present(s) ? stage_reset_value(12'(off)) : 32'h0;
      reg_rd(HostSet, set_reg(s, 12'(off)), v);
      if (v !== want) begin
        fail($sformatf("set %0d %s 0x%08h after reset, expected 0x%08h", s,
                       stage_reg_name(12'(off)), v, want));
      end
    end
  end
  for (int unsigned e = 0; e < (every_set ? 16 : 1); e++) begin
    reg_rd(HostSet, RXfer + 12'(4 * e), v);
    if (v !== 32'h0) fail($sformatf("XFER_STATUS[%0d] 0x%08h after reset", e, v));
  end
endtask
