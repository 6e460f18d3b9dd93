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

// Reset values of the DMA chapter.
task automatic check_reset_state();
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
  for (int s = 0; s < 9; s += 4) begin
    // A set of a hart the configuration lacks has no storage and reads 0.
    logic [31:0] reps;
    reps = ((s < NumHarts) || (s == HostSet)) ? 32'h1 : 32'h0;
    reg_rd(HostSet, set_reg(s, RReps1), v);
    if (v != reps) fail($sformatf("set %0d REPS1 %0d after reset", s, v));
    reg_rd(HostSet, set_reg(s, RReps2), v);
    if (v != reps) fail($sformatf("set %0d REPS2 %0d after reset", s, v));
    reg_rd(HostSet, set_reg(s, RIrqSt), v);
    if (v[1:0] != 2'b00) fail($sformatf("set %0d IRQ_STATUS %0d after reset", s, v));
  end
  reg_rd(HostSet, RXfer, v);
  if (v[17:16] != 2'd0) fail($sformatf("XFER_STATUS[0] state %0d after reset", v[17:16]));
endtask
