// tb_debug_ports: unit bench of the debug module (nj_debug) at sensor_node through its ports
// only, written from "RISC-V External Debug Support" 1.0 and the debug chapter; also the
// netlist smoke bench of the nj_debug partition (make pnr-smoke PART=nj_debug).
//
// DMI: a debugger in the SoC clock domain (400 MHz) offers requests after 0 to +dly= SoC
// cycles, holds them until ready, takes responses with +bp= percent backpressure, one
// access at a time or back to back (the next request in the cycle after the previous one
// was accepted). Harts: nj_debug_tb_hart per hart in the cluster domain (500 MHz), reset by
// the power-on reset and, two cycles later, by ndmreset_o. Reference: nj_debug_tb_ref of
// nj_debug_tb_ref_pkg. A read passes if its data equal a value the model gives in some
// cluster cycle between its acceptance (or the previous response) and its response.
// Checked every cycle: response handshake (valid held, data stable, one response per
// request, in order, resp 0, data 0 for writes and no-ops), haltreq, resumereq and
// ndmreset_o against the model while no dmcontrol write is in flight, cmd_valid on one hart
// only and only for a command of the model with its payload, dmi_pending_o and
// soc_dmi_pending_o against the traffic. Tests (+test=): directed, random (+iters= rounds
// of random debugger operations, power-on resets under traffic), sticky (cmderr 1 kept when
// the command then fails). One test per file
// (nj_debug_tb_test_*.svh).
`timescale 1ns / 1ps
`ifndef NJ_CFG_SEL
`define NJ_CFG_SEL 1
`endif
module tb_debug_ports;
  import nj_pkg::*;
  import nj_debug_tb_ref_pkg::*;

  localparam nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::cfg_select(`NJ_CFG_SEL);
  localparam int unsigned N = Cfg.NumHarts;
  localparam int unsigned Flen = Cfg.Flen;
  localparam int unsigned Timeout = 400;

  // ---------------------------------------------------------------------------------------
  // Clocks and resets (cluster 500 MHz, SoC 400 MHz, edges never coincide)
  // ---------------------------------------------------------------------------------------
  logic clk;
  logic soc_clk;
  logic rst_n;
  logic soc_rst_n;
  initial clk = 1'b0;
  always #1 clk = !clk;
  initial begin
    soc_clk = 1'b0;
    #0.3;
    forever #1.25 soc_clk = !soc_clk;
  end

  // ---------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------
  logic                       dmi_req_valid;
  logic                       dmi_req_ready;
  nj_debug_pkg::nj_dmi_req_t  dmi_req;
  logic                       dmi_rsp_valid;
  logic                       dmi_rsp_ready;
  nj_debug_pkg::nj_dmi_rsp_t  dmi_rsp;
  logic                       soc_dmi_pending;
  nj_dbg_req_t       [N-1:0]  dbg_req;
  nj_dbg_rsp_t       [N-1:0]  dbg_rsp;
  logic                       ndmreset;
  logic                       dmi_pending;

  nj_debug #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .soc_clk_i        (soc_clk),
      .soc_rst_ni       (soc_rst_n),
      .dmi_req_valid_i  (dmi_req_valid),
      .dmi_req_ready_o  (dmi_req_ready),
      .dmi_req_i        (dmi_req),
      .dmi_rsp_valid_o  (dmi_rsp_valid),
      .dmi_rsp_ready_i  (dmi_rsp_ready),
      .dmi_rsp_o        (dmi_rsp),
      .soc_dmi_pending_o(soc_dmi_pending),
      .dbg_req_o        (dbg_req),
      .dbg_rsp_i        (dbg_rsp),
      .sys_rst_held_i   (1'b0),
      .ndmreset_o       (ndmreset),
      .dmi_pending_o    (dmi_pending)
  );

  // ---------------------------------------------------------------------------------------
  // Harts: the cluster reset follows ndmreset_o two cycles later (reset synchronizer)
  // ---------------------------------------------------------------------------------------
  logic [1:0] ndm_q;
  logic       hart_rst_n;
  logic [N-1:0] hold_ack;
  int unsigned halt_dly_max = 4;
  int unsigned ack_dly_min = 1;
  int unsigned ack_dly_max = 1;

  always_ff @(posedge clk or negedge rst_n) begin : proc_ndm_sync
    if (!rst_n) ndm_q <= 2'b00;
    else ndm_q <= {ndm_q[0], ndmreset};
  end
  assign hart_rst_n = rst_n && !ndm_q[1];

  for (genvar h = 0; h < N; h++) begin : gen_hart
    nj_debug_tb_hart #(
        .Flen  (Flen),
        .HartId(h)
    ) u_hart (
        .clk_i         (clk),
        .rst_ni        (hart_rst_n),
        .dbg_req_i     (dbg_req[h]),
        .dbg_rsp_o     (dbg_rsp[h]),
        .hold_ack_i    (hold_ack[h]),
        .halt_dly_max_i(halt_dly_max),
        .ack_dly_min_i (ack_dly_min),
        .ack_dly_max_i (ack_dly_max)
    );
  end

  // ---------------------------------------------------------------------------------------
  // Reference model and bench state
  // ---------------------------------------------------------------------------------------
  nj_debug_tb_ref ref_m = new(N, Flen);
  int unsigned errors = 0;
  int unsigned epoch = 0;  // incremented by every power-on reset of the bench
  bit in_reset = 1'b1;
  longint unsigned cyc = 0;
  longint unsigned soc_cyc = 0;
  int unsigned dly_max = 3;
  int unsigned bp_pct = 25;
  int unsigned por_resets = 0;
  int unsigned busy_hits = 0;  // accesses applied while busy (cmderr 1 cases)
  int unsigned reads_checked = 0;
  int unsigned dmi_accesses = 0;
  int unsigned dmi_b2b = 0;
  int unsigned busy_seen = 0;  // abstractcs reads that returned busy
  int unsigned lat_min = '1;  // SoC cycles from request offered to response valid
  int unsigned lat_max = 0;
  bit busy_hit_evt = 0;  // an access applied while busy in this SoC cycle (cmderr 1 case)

  function automatic void fail(string msg);
    errors++;
    if (errors < 20) $display("ERROR %0t (cycle %0d): %s", $time, cyc, msg);
  endfunction

  function automatic bit [MaxSel-1:0] halted_vec();
    bit [MaxSel-1:0] v;
    v = '0;
    for (int h = 0; h < N; h++) v[h] = dbg_rsp[h].halted;
    return v;
  endfunction

  // ---------------------------------------------------------------------------------------
  // DMI driver (SoC domain): signals change at the falling edge, handshakes take effect at
  // the next rising edge
  // ---------------------------------------------------------------------------------------
  typedef struct {
    bit [6:0]  addr;
    bit [1:0]  op;
    bit [31:0] data;
    int unsigned id;
    bit        b2b;
    int        busy;  // busy when the debug module may first see the access
    bit [MaxSel-1:0] halted;  // the harts' halted states then
    longint unsigned t_offer;  // SoC cycle in which the request was first offered
  } acc_t;

  acc_t req_q[$];  // to be offered
  acc_t out_q[$];  // accepted, response not taken
  bit [31:0] rd_data[int unsigned];
  bit        done[int unsigned];
  int unsigned next_id = 0;
  bit [31:0] cand_q[$];  // values the head read may return
  bit        hs_req = 0;
  bit        hs_rsp = 0;
  bit [31:0] rsp_cap;
  int unsigned gap = 0;
  int unsigned req_wait = 0;
  int unsigned rsp_wait = 0;
  bit        rsp_seen_q = 0;
  nj_debug_pkg::nj_dmi_rsp_t rsp_q;
  int unsigned soc_idle = 0;
  bit        req_prev = 0;

  function automatic bit ctl_wr_in_flight();
    foreach (out_q[i]) if (out_q[i].addr == ADmcontrol && out_q[i].op == 2) return 1;
    return hs_req && req_q[0].addr == ADmcontrol && req_q[0].op == 2;
  endfunction

  function automatic bit cmd_wr_in_flight();
    foreach (out_q[i]) if (out_q[i].addr == ACommand && out_q[i].op == 2) return 1;
    return hs_req && req_q[0].addr == ACommand && req_q[0].op == 2;
  endfunction

  // Response of the oldest accepted access.
  task automatic take_response(bit [31:0] data);
    acc_t a;
    a = out_q.pop_front();
    dmi_accesses++;
    if (a.op == 1) begin
      reads_checked++;
      if (a.addr == AAbstractcs && data[12]) busy_seen++;
      if (cand_q.find_first_index(x) with (x == data).size() == 0) begin
        fail($sformatf("read of 0x%02x returned 0x%08x, model allows %p", a.addr, data, cand_q));
      end
      ref_m.rd_effect(a.addr, a.busy);
      if (a.busy == 1 && a.addr inside {AData0, AData1}) begin
        busy_hits++;
        busy_hit_evt = 1;
      end
    end else begin
      if (data != 0) fail($sformatf("write or no-op response data 0x%08x", data));
      if (a.op == 2) begin
        if (a.busy == 1 && a.addr inside {AData0, AData1, AAbstractcs, ACommand}) begin
          busy_hits++;
          busy_hit_evt = 1;
        end
        ref_m.wr(a.addr, a.data, a.halted, a.busy);
      end
    end
    cand_q.delete();
    rd_data[a.id] = data;
    done[a.id] = 1;
    if (out_q.size() != 0) begin
      out_q[0].busy = busy_before();
      out_q[0].halted = halted_vec();
    end
  endtask

  always @(negedge soc_clk) begin : proc_dmi_driver
    soc_cyc++;
    busy_hit_evt = 0;
    if (!soc_rst_n || in_reset) begin
      dmi_req_valid = 1'b0;
      dmi_rsp_ready = 1'b0;
      req_q.delete();
      out_q.delete();
      cand_q.delete();
      hs_req = 0;
      hs_rsp = 0;
      rsp_seen_q = 0;
      gap = 0;
      req_prev = 0;
      soc_idle = 0;
    end else begin
      // Handshakes of the rising edge just passed.
      if (hs_rsp) begin
        hs_rsp = 0;
        rsp_seen_q = 0;
        take_response(rsp_cap);
      end
      if (hs_req) begin
        hs_req = 0;
        if (out_q.size() == 0) begin
          req_q[0].busy = busy_before();
          req_q[0].halted = halted_vec();
        end
        out_q.push_back(req_q.pop_front());
        dmi_req_valid = 1'b0;
        gap = $urandom_range(dly_max, 0);
        req_wait = 0;
      end
      // Response channel checks.
      if (rsp_seen_q && (!dmi_rsp_valid || dmi_rsp != rsp_q))
        fail("DMI response dropped or changed before it was taken");
      if (dmi_rsp_valid && out_q.size() == 0) fail("DMI response without a request");
      if (dmi_rsp_valid && dmi_rsp.resp != 2'b00) fail("DMI response code not 0");
      if (dmi_rsp_valid && !rsp_seen_q && out_q.size() == 1 && !out_q[0].b2b) begin
        lat_min = (soc_cyc - out_q[0].t_offer < lat_min) ? soc_cyc - out_q[0].t_offer : lat_min;
        lat_max = (soc_cyc - out_q[0].t_offer > lat_max) ? soc_cyc - out_q[0].t_offer : lat_max;
      end
      rsp_seen_q = dmi_rsp_valid;
      rsp_q = dmi_rsp;
      if (out_q.size() != 0 && !dmi_rsp_valid) begin
        rsp_wait++;
        if (rsp_wait == Timeout) fail("no DMI response");
      end else begin
        rsp_wait = 0;
      end
      // Next request: after a random gap, or in this cycle for a back-to-back access.
      if (!dmi_req_valid && req_q.size() != 0) begin
        if (req_q[0].b2b) gap = 0;
        if (gap == 0) begin
          dmi_req_valid = 1'b1;
          dmi_req.addr = req_q[0].addr;
          dmi_req.op = nj_debug_pkg::nj_dmi_op_e'(req_q[0].op);
          dmi_req.data = req_q[0].data;
          req_q[0].t_offer = soc_cyc;
        end else begin
          gap--;
        end
      end
      if (dmi_req_valid && dmi_req_ready) begin
        hs_req = 1;
      end else if (dmi_req_valid) begin
        req_wait++;
        if (req_wait == Timeout) fail("DMI request never accepted");
      end
      // Response ready with backpressure; the handshake takes effect at the next edge.
      dmi_rsp_ready = ($urandom_range(99, 0) >= bp_pct);
      if (dmi_rsp_valid && dmi_rsp_ready && out_q.size() != 0) begin
        hs_rsp = 1;
        rsp_cap = dmi_rsp.data;
      end
      // soc_dmi_pending_o: high after a request was offered; low when the port is idle.
      if (req_prev && !soc_dmi_pending) fail("soc_dmi_pending_o low after a request offer");
      if (!dmi_req_valid && out_q.size() == 0 && req_q.size() == 0) soc_idle++;
      else soc_idle = 0;
      if (soc_idle > 8 && soc_dmi_pending) fail("soc_dmi_pending_o high on an idle DMI");
      req_prev = dmi_req_valid;
    end
  end

  // One access; returns the read data (0 for writes). Returns early on a power-on reset.
  task automatic dmi(bit [1:0] op, bit [6:0] addr, bit [31:0] data, output bit [31:0] rdata,
                     input bit b2b = 0);
    acc_t a;
    int unsigned my_epoch;
    my_epoch = epoch;
    a.addr = addr;
    a.op = op;
    a.data = data;
    a.id = next_id++;
    a.b2b = b2b;
    if (b2b) dmi_b2b++;
    req_q.push_back(a);
    wait (done.exists(a.id) || epoch != my_epoch);
    rdata = done.exists(a.id) ? rd_data[a.id] : '0;
    done.delete(a.id);
    rd_data.delete(a.id);
  endtask

  task automatic rd(bit [6:0] addr, output bit [31:0] v);
    dmi(2'd1, addr, 0, v);
  endtask

  task automatic wr(bit [6:0] addr, bit [31:0] v);
    bit [31:0] unused;
    dmi(2'd2, addr, v, unused);
  endtask

  // Several accesses offered back to back, responses in order.
  task automatic dmi_seq(bit [1:0] ops[], bit [6:0] addrs[], bit [31:0] datas[]);
    int unsigned first;
    int unsigned my_epoch;
    my_epoch = epoch;
    first = next_id;
    foreach (ops[i]) begin
      acc_t a;
      a.addr = addrs[i];
      a.op = ops[i];
      a.data = datas[i];
      a.id = next_id++;
      a.b2b = (i != 0);
      if (i != 0) dmi_b2b++;
      req_q.push_back(a);
    end
    wait (done.exists(next_id - 1) || epoch != my_epoch);
    for (int unsigned id = first; id < next_id; id++) begin
      done.delete(id);
      rd_data.delete(id);
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Hart port monitor (cluster domain): the command handshake, the model's hart-side state
  // and the candidates of the read at the head of the DMI
  // ---------------------------------------------------------------------------------------
  bit          obs_active = 0;
  bit          obs_acked = 0;
  bit          obs_done = 0;
  int unsigned obs_hart;
  nj_dbg_req_t obs_req;
  bit          obs_err;
  bit   [63:0] obs_rdata;
  longint unsigned last_done = 0;
  bit [N-1:0]  valid_q = '0;
  bit [N-1:0]  armed_q = '0;
  int unsigned pend_idle = 0;
  int unsigned pend_busy = 0;
  int unsigned cmds_seen = 0;

  // 1: the debug module must be busy now; 0: must not be; Maybe: either.
  function automatic int busy_state();
    if (ref_m.cmd_out && obs_active && !obs_done) return 1;
    if (!ref_m.cmd_out && !obs_active && !cmd_wr_in_flight() && cyc > last_done + 2) return 0;
    return Maybe;
  endfunction

  // The same for an access about to reach the debug module (its own command not counted).
  function automatic int busy_before();
    if (ref_m.cmd_out && obs_active && !obs_done) return 1;
    if (!ref_m.cmd_out && !obs_active && cyc > last_done + 2) return 0;
    return Maybe;
  endfunction

  task automatic monitor_reset();
    obs_active = 0;
    obs_acked = 0;
    obs_done = 0;
    valid_q = '0;
    armed_q = '0;
    pend_idle = 0;
    pend_busy = 0;
  endtask

  always @(negedge clk) begin : proc_hart_monitor
    bit [MaxSel-1:0] hv;
    int nvalid;
    cyc++;
    if (in_reset || !rst_n) begin
      monitor_reset();
    end else begin
      hv = halted_vec();
      // Candidates of the head read, before and after this cycle's hart-driven updates.
      if (out_q.size() != 0 && out_q[0].op == 1)
        ref_m.candidates(out_q[0].addr, hv, busy_state(), cand_q);
      for (int h = 0; h < N; h++) armed_q[h] = ref_m.resume_armed[h];
      ref_m.hart_cycle(hv);
      // Command handshake.
      nvalid = 0;
      for (int h = 0; h < N; h++) begin
        if (dbg_req[h].cmd_valid) nvalid++;
        if (dbg_req[h].cmd_valid && !valid_q[h]) begin
          if (obs_active) fail($sformatf("hart %0d: cmd_valid while an access is open", h));
          if (!ref_m.cmd_out && !cmd_wr_in_flight())
            fail($sformatf("hart %0d: cmd_valid without a command", h));
          obs_active = 1;
          obs_acked = 0;
          obs_done = 0;
          obs_hart = h;
          obs_req = dbg_req[h];
          cmds_seen++;
        end
        if (obs_active && h == obs_hart) begin
          if (dbg_req[h].cmd_valid && dbg_rsp[h].cmd_ack && !obs_acked) begin
            obs_acked = 1;
            obs_err = dbg_rsp[h].cmd_err;
            obs_rdata = dbg_rsp[h].cmd_rdata;
          end
          if (!dbg_req[h].cmd_valid && valid_q[h] && !obs_acked) begin
            if (dbg_rsp[h].halted) fail($sformatf("hart %0d: cmd_valid fell before cmd_ack", h));
            obs_done = 1;
          end
          if (obs_acked && !dbg_req[h].cmd_valid && !dbg_rsp[h].cmd_ack) obs_done = 1;
          if (!dbg_rsp[h].halted && !obs_done) obs_done = 1;
        end
        valid_q[h] = dbg_req[h].cmd_valid;
      end
      if (nvalid > 1) fail("cmd_valid on more than one hart");
      // Match the observed access with the model's command.
      if (ref_m.cmd_out && obs_active) begin
        if (obs_hart != ref_m.cmd_hart || obs_req.cmd_kind != ref_m.exp_kind ||
            obs_req.cmd_write != ref_m.exp_write || obs_req.cmd_wide != ref_m.exp_wide ||
            obs_req.cmd_regno != ref_m.exp_regno ||
            (ref_m.exp_write && obs_req.cmd_wdata != ref_m.exp_wdata))
          fail($sformatf(
               {
                 "access to hart %0d kind %0d w%0d wide%0d regno 0x%03x data 0x%016x,",
                 " model: hart %0d kind %0d w%0d wide%0d regno 0x%03x data 0x%016x"
               },
               obs_hart,
               obs_req.cmd_kind,
               obs_req.cmd_write,
               obs_req.cmd_wide,
               obs_req.cmd_regno,
               obs_req.cmd_wdata,
               ref_m.cmd_hart,
               ref_m.exp_kind,
               ref_m.exp_write,
               ref_m.exp_wide,
               ref_m.exp_regno,
               ref_m.exp_wdata
               ));
        if (obs_done) begin
          if (obs_acked) ref_m.cmd_result(obs_err, obs_rdata);
          else ref_m.cmd_lost();
          obs_active = 0;
          last_done = cyc;
        end
      end else if (ref_m.cmd_out && !dbg_rsp[ref_m.cmd_hart].halted) begin
        ref_m.cmd_lost();
        last_done = cyc;
      end else if (!ref_m.cmd_out && obs_active && obs_done && !cmd_wr_in_flight()) begin
        fail("access to a hart that the model did not send");
        obs_active = 0;
      end
      if (out_q.size() != 0 && out_q[0].op == 1)
        ref_m.candidates(out_q[0].addr, hv, busy_state(), cand_q);
      // Run control outputs against the model.
      if (!ctl_wr_in_flight()) begin
        if (ndmreset != ref_m.ndmreset) fail("ndmreset_o differs from the model");
        for (int h = 0; h < N; h++) begin
          if (dbg_req[h].haltreq != ref_m.haltreq[h])
            fail($sformatf(
                 "hart %0d: haltreq %0d, model %0d", h, dbg_req[h].haltreq, ref_m.haltreq[h]));
          if (dbg_req[h].resumereq && !ref_m.resume_armed[h] && !armed_q[h])
            fail($sformatf("hart %0d: resumereq without a resume request", h));
          if (!dbg_req[h].resumereq && ref_m.resume_armed[h] && dbg_rsp[h].halted)
            fail($sformatf("hart %0d: resume request not sent", h));
        end
      end
      // dmi_pending_o against the traffic and busy.
      if (out_q.size() == 0 && !hs_req && busy_state() == 0) pend_idle++;
      else pend_idle = 0;
      if (pend_idle > 2 && dmi_pending) fail("dmi_pending_o high while idle");
      if (busy_state() == 1) pend_busy++;
      else pend_busy = 0;
      if (pend_busy > 2 && !dmi_pending) fail("dmi_pending_o low while busy");
    end
  end

  // Test plan cover point dbg.cmderr_busy (--coverage-user): a DMI access to data0, data1,
  // abstractcs or command applied while an abstract command is busy.
  dbg_cmderr_busy :
  cover property (@(posedge soc_clk) disable iff (!soc_rst_n) busy_hit_evt);

  // ---------------------------------------------------------------------------------------
  // Sequences of a debugger
  // ---------------------------------------------------------------------------------------
  task automatic expect_rd(bit [6:0] addr, bit [31:0] exp, string what);
    bit [31:0] v;
    rd(addr, v);
    if (v != exp && !in_reset) fail($sformatf("%s: read 0x%08x, expected 0x%08x", what, v, exp));
  endtask

  function automatic bit [31:0] dmc(int unsigned h, bit halt = 0, bit resume = 0, bit ackhr = 0,
                                    bit ndm = 0);
    return {halt, resume, 1'b0, ackhr, 8'd0, 4'(h), 14'd0, ndm, 1'b1};
  endfunction

  // Polls dmstatus until (status & mask) == val; fails after `tries` reads.
  task automatic poll_status(bit [31:0] mask, bit [31:0] val, string what, int tries = 40);
    bit [31:0] v;
    int unsigned my_epoch;
    my_epoch = epoch;
    for (int i = 0; i < tries; i++) begin
      rd(ADmstatus, v);
      if (epoch != my_epoch || (v & mask) == val) return;
    end
    fail($sformatf("%s: dmstatus 0x%08x after %0d reads", what, v, tries));
  endtask

  task automatic halt_hart(int unsigned h);
    wr(ADmcontrol, dmc(h, 1));
    poll_status(32'h300, 32'h300, $sformatf("halt of hart %0d", h));
  endtask

  task automatic resume_hart(int unsigned h);
    wr(ADmcontrol, dmc(h, 0, 1));
    poll_status(32'h30c00, 32'h30c00, $sformatf("resume of hart %0d", h));
  endtask

  // Polls abstractcs until busy is 0 and the bench sees the command complete.
  task automatic wait_idle(output bit [31:0] acs);
    int unsigned my_epoch;
    my_epoch = epoch;
    for (int i = 0; i < 60; i++) begin
      rd(AAbstractcs, acs);
      if (epoch != my_epoch) return;
      if (!acs[12] && busy_state() == 0) return;
    end
    fail($sformatf("abstract command never completed (abstractcs 0x%08x)", acs));
  endtask

  // Access Register: size, transfer, write, regno.
  function automatic bit [31:0] aar(bit [15:0] regno, bit write, bit [2:0] size = 3'd2,
                                    bit transfer = 1);
    return {8'd0, 1'b0, size, 1'b0, 1'b0, transfer, write, regno};
  endfunction

  // One command; returns abstractcs after it completed.
  task automatic run_cmd(bit [31:0] command, output bit [31:0] acs);
    wr(ACommand, command);
    wait_idle(acs);
  endtask

  task automatic expect_cmd(bit [31:0] command, bit [2:0] cmderr, string what);
    bit [31:0] acs;
    run_cmd(command, acs);
    if (acs[10:8] != cmderr && !in_reset)
      fail($sformatf("%s: cmderr %0d, expected %0d", what, acs[10:8], cmderr));
    if (acs[10:8] != 0) wr(AAbstractcs, 32'h700);
  endtask

  task automatic por(int unsigned cycles);
    in_reset = 1'b1;
    epoch++;
    // The simulator evaluates a checker's disable iff at the attempt's first clock edge only, so
    // an attempt begun before an asynchronous reset would fail at the next edge: the bound
    // checkers are stopped from the reset's assertion to its release.
    $assertkill;
    rst_n = 1'b0;
    #0.7;
    soc_rst_n = 1'b0;
    ref_m.por();
    repeat (cycles) @(posedge clk);
    #0.3;
    rst_n = 1'b1;
    repeat ($urandom_range(3, 0)) @(posedge soc_clk);
    #0.4;
    soc_rst_n = 1'b1;
    repeat (4) @(posedge soc_clk);
    $asserton;
    in_reset = 1'b0;
  endtask

  `include "nj_debug_tb_test_directed.svh"
  `include "nj_debug_tb_test_random.svh"
  `include "nj_debug_tb_test_sticky.svh"

  // ---------------------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------------------
  initial begin : proc_main
    string test;
    int unsigned seed;
    int unsigned iters;
    longint unsigned c0;
    if (!$value$plusargs("test=%s", test)) test = "directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("iters=%d", iters)) iters = 40;
    if (!$value$plusargs("dly=%d", dly_max)) dly_max = 3;
    if (!$value$plusargs("bp=%d", bp_pct)) bp_pct = 25;
    void'($urandom(seed));
    hold_ack = '0;
    dmi_req_valid = 1'b0;
    dmi_req = '0;
    dmi_rsp_ready = 1'b0;
    rst_n = 1'b0;
    soc_rst_n = 1'b0;
    por(4);
    c0 = cyc;
    if (test == "directed") test_directed();
    else if (test == "random") test_random(iters);
    else if (test == "sticky") test_sticky();
    else fail($sformatf("unknown test %s", test));
    errors += gen_hart[0].u_hart.errors + ref_m.bench_errors;
    if (N > 1) errors += gen_hart[1].u_hart.errors;
    $display($sformatf(
                 {"PERF debug_ports %s: dmi_accesses %0d (back-to-back %0d) reads_checked %0d",
                  " commands %0d accesses_at_harts %0d busy_hits %0d cmderr_set 1:%0d 2:%0d 3:%0d",
                  " 4:%0d por_resets %0d cycles %0d dmi_latency_soc_cycles %0d..%0d"}, test,
                   dmi_accesses, dmi_b2b, reads_checked, ref_m.commands, cmds_seen, busy_hits,
                   ref_m.cmderr_set[1], ref_m.cmderr_set[2], ref_m.cmderr_set[3],
                   ref_m.cmderr_set[4], por_resets, cyc - c0, lat_min, lat_max));
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin : proc_timeout
    #(2ms);
    $display("TEST FAILED: timeout");
    $fatal(1);
  end

endmodule
