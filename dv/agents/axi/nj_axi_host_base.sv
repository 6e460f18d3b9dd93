// nj_axi_host_base: what every operation of the host agent shares, the agent's own
// (nj_axi_host_agent, which extends this class) and its ndmreset-timed ones
// (nj_axi_host_ndm_ops, which holds a handle of it): the host-slave port (s_axi_*, 64 bits,
// 4-bit ID), the test-bench control interface and the DMI agent, the settings read from
// plusargs, the error, ndmreset and answer counters, and the AXI channel tasks. Those present
// an AW or AR, hold a valid until its ready, wait for a B or R with random backpressure and
// draw the random delays and valid gaps.
//
// Random numbers come from the run's seeded generator, shared by every thread of the test
// bench: a task draws only where its callers drew before, in the same order, so that every
// choice, and therefore every cycle count, stays the same from run to run.
//
// Timing convention as the memory agent: handshakes are evaluated at the falling edge and
// take effect at the next rising edge.
class nj_axi_host_base;
  virtual nj_axi_if #(.DW(64), .IW(4)) vif;
  virtual nj_tb_ctl_if ctl;
  nj_dmi_agent dmi;  // DMI accesses of the host program (set by the test bench)
  nj_axi_cov cov;
  nj_host_port_check port;
  int unsigned max_delay = 3;
  int unsigned valid_gap_pct = 0;
  int unsigned gap_turn[3] = '{0, 0, 0};
  int unsigned timeout = 200000;
  int unsigned bp_b = 0;
  int unsigned bp_r = 0;
  // +host_arg=<text>: its first 8 characters, the first in bits 7:0 (a test's run option).
  bit [63:0] host_arg = '0;
  int unsigned errors = 0;
  // ndmreset sequences seen (the sequence's drain mode rising: from then on the cluster's
  // answers to what it had accepted may be SLVERR) and accesses presented before one began
  // and answered after.
  int unsigned ndm_resets = 0;
  int unsigned ndm_spanned = 0;
  // The last access found no answer (completed with code 4).
  bit timed_out = 0;

  // Channels, numbered as the coverage's stall and valid-gap points count them.
  localparam int unsigned ChAw = 0;
  localparam int unsigned ChW = 1;
  localparam int unsigned ChAr = 2;
  localparam int unsigned ChR = 3;
  localparam int unsigned ChB = 4;

  function new(
  virtual nj_axi_if #(
      .DW(64),
      .IW(4)
  ) vif,
  virtual nj_tb_ctl_if ctl);
    int unsigned v;
    string arg;
    this.vif = vif;
    this.ctl = ctl;
    cov = new("axi_s");
    port = new(vif);
    if ($value$plusargs("host_delay=%d", v)) max_delay = v;
    if ($value$plusargs("host_timeout=%d", v)) timeout = v;
    if ($value$plusargs("host_valid_gap=%d", v)) valid_gap_pct = (v > 100) ? 100 : v;
    if ($value$plusargs("host_bp=%d", v)) begin
      bp_b = v;
      bp_r = v;
    end
    if ($value$plusargs("host_bp_b=%d", v)) bp_b = v;
    if ($value$plusargs("host_bp_r=%d", v)) bp_r = v;
    if ($value$plusargs("host_arg=%s", arg)) begin
      for (int i = 0; i < 8 && i < arg.len(); i++) host_arg[8*i+:8] = arg[i];
    end
    // A ready that is never high would hang the port.
    if (bp_b > 90) bp_b = 90;
    if (bp_r > 90) bp_r = 90;
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 10) $display("HOST AGENT ERROR: %s", msg);
  endfunction

  task automatic idle();
    vif.awvalid <= 1'b0;
    vif.wvalid <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.bready <= 1'b1;
    vif.rready <= 1'b1;
    vif.awid <= '0;
    vif.awaddr <= '0;
    vif.awlen <= '0;
    vif.awsize <= 3'd3;
    vif.awburst <= 2'b01;
    vif.awlock <= 1'b0;
    vif.awcache <= '0;
    vif.awprot <= '0;
    vif.awqos <= '0;
    vif.wdata <= '0;
    vif.wstrb <= '0;
    vif.wlast <= 1'b0;
    vif.arid <= '0;
    vif.araddr <= '0;
    vif.arlen <= '0;
    vif.arsize <= 3'd3;
    vif.arburst <= 2'b01;
    vif.arlock <= 1'b0;
    vif.arcache <= '0;
    vif.arprot <= '0;
    vif.arqos <= '0;
  endtask

  // Counts the ndmreset sequences: the drain mode of the reset sequence rising while the
  // reset pins are released.
  task automatic count_ndmresets();
    forever begin
      @(posedge ctl.soc_drain);
      if (ctl.rst_req !== 1'b1 && vif.rst_n === 1'b1) ndm_resets++;
    end
  endtask

  // An access presented at ndm_start (ndm_resets then) is answered now.
  function void note_answer(int unsigned ndm_start);
    if (ndm_resets != ndm_start) ndm_spanned++;
  endfunction

  // A missing answer: an error, the request removed from the port checker's tables.
  function void answer_timeout(string what, bit write, bit [3:0] id);
    error(what);
    timed_out = 1;
    if (write) port.abandon_write(id);
    else port.abandon_read(id);
  endfunction

  // AXI size code of an access of 1, 2, 4 or 8 bytes.
  function bit [2:0] size_code(int unsigned size);
    return (size >= 8) ? 3'd3 : (size >= 4) ? 3'd2 : (size >= 2) ? 3'd1 : 3'd0;
  endfunction

  task automatic random_delay();
    repeat ($urandom_range(max_delay)) @(posedge vif.clk);
  endtask

  // Valid-gap mode: cycles channel's valid (ChAw, ChW, ChAr) is held low, 0 for none.
  function int unsigned valid_gap(int unsigned channel);
    int unsigned cls;
    int unsigned cycles;
    if (valid_gap_pct == 0 || $urandom_range(99) >= valid_gap_pct) return 0;
    cls = gap_turn[channel];
    gap_turn[channel] = (cls == 2) ? 0 : cls + 1;
    cycles = (cls == 0) ? 1 : (cls == 1) ? $urandom_range(7, 2) : $urandom_range(15, 8);
    cov.valid_gap(channel, cycles);
    return cycles;
  endfunction

  // Ready of a response channel for the next cycle: low with probability pct percent; at 0
  // high without drawing a random number.
  function bit resp_ready(int unsigned pct);
    if (pct == 0) return 1'b1;
    return ($urandom_range(99) >= pct);
  endfunction

  // The AW of an INCR burst of beats beats of size code size (valid as given), driven at the
  // next rising edge.
  task automatic present_aw(bit [3:0] id, bit [31:0] addr, int unsigned beats, bit [2:0] size,
                            bit valid);
    vif.awid <= id;
    vif.awaddr <= addr;
    vif.awlen <= 8'(beats - 1);
    vif.awsize <= size;
    vif.awburst <= 2'b01;
    vif.awvalid <= valid;
  endtask

  // The AR of an INCR burst, as present_aw.
  task automatic present_ar(bit [3:0] id, bit [31:0] addr, int unsigned beats, bit [2:0] size,
                            bit valid);
    vif.arid <= id;
    vif.araddr <= addr;
    vif.arlen <= 8'(beats - 1);
    vif.arsize <= size;
    vif.arburst <= 2'b01;
    vif.arvalid <= valid;
  endtask

  // Beat sent (from 0) of a W burst of beats 64-bit beats from the pending burst request's
  // buffer, all bytes written; WLAST on the last beat.
  task automatic present_burst_beat(int unsigned sent, int unsigned beats, bit valid);
    vif.wdata <= nj_tb_pkg::nj_host_burst_word(int'(sent));
    vif.wstrb <= 8'hff;
    vif.wlast <= (sent == beats - 1);
    vif.wvalid <= valid;
  endtask

  // Beat sent of a burst at addr reaches the design at this falling edge's handshake: the
  // model sees it now, in host order.
  function void report_burst_beat(bit [31:0] addr, int unsigned sent);
    longint word = longint'(nj_tb_pkg::nj_host_burst_word(int'(sent)));
    nj_tb_pkg::nj_sb_host_write(int'(addr + 8 * sent), 8, word);
  endfunction

  task automatic set_valid(int unsigned channel, bit valid);
    case (channel)
      ChAw: vif.awvalid <= valid;
      ChW: vif.wvalid <= valid;
      default: vif.arvalid <= valid;
    endcase
  endtask

  function bit ready(int unsigned channel);
    case (channel)
      ChAw: return vif.awready;
      ChW: return vif.wready;
      default: return vif.arready;
    endcase
  endfunction

  // A presented AW, W or AR: a valid presented low is raised gap rising edges later; then
  // the falling edges are sampled until ready is seen or timeout of them have seen it low.
  // Returns at the falling edge of the handshake (the caller drops valid with drop_valid):
  // cycles falling edges sampled, waited of them with ready low.
  task automatic await_handshake(int unsigned channel, int unsigned gap, output int unsigned cycles,
                                 output int unsigned waited);
    bit taken;
    cycles = 0;
    waited = 0;
    if (gap > 0) begin
      repeat (gap) @(posedge vif.clk);
      set_valid(channel, 1'b1);
    end
    do begin
      @(negedge vif.clk);
      cycles++;
      taken = ready(channel);
      if (!taken) waited++;
    end while (!taken && cycles < timeout);
  endtask

  // The valid of a handshake just taken (or given up) falls at the next rising edge.
  task automatic drop_valid(int unsigned channel);
    @(posedge vif.clk);
    set_valid(channel, 1'b0);
  endtask

  function bit answer_valid(int unsigned channel);
    return (channel == ChB) ? vif.bvalid : vif.rvalid;
  endfunction

  function bit answer_ready(int unsigned channel);
    return (channel == ChB) ? vif.bready : vif.rready;
  endfunction

  task automatic set_answer_ready(int unsigned channel, bit ready);
    if (channel == ChB) vif.bready <= ready;
    else vif.rready <= ready;
  endtask

  // The B (channel ChB) or R beat (ChR) of a single access, its ready low with probability
  // pct percent in each cycle (resp_ready). Returns at the falling edge of the handshake
  // with answered set, or with it clear once timeout falling edges have passed; waited:
  // the cycles the valid waited for ready.
  task automatic await_response(int unsigned channel, int unsigned pct, output int unsigned waited,
                                output bit answered);
    int unsigned n = 0;
    waited = 0;
    set_answer_ready(channel, resp_ready(pct));
    do begin
      @(negedge vif.clk);
      n++;
      if (answer_valid(channel) && answer_ready(channel)) break;
      if (answer_valid(channel)) waited++;
      @(posedge vif.clk);
      set_answer_ready(channel, resp_ready(pct));
    end while (n < timeout);
    answered = (n < timeout);
  endtask

  // Falling edges sampled until the B (ChB) or R (ChR) valid is seen, at most limit of them;
  // the ready is left as it is.
  task automatic await_answer_valid(int unsigned channel, int unsigned limit,
                                    output int unsigned cycles);
    bit seen;
    cycles = 0;
    do begin
      @(negedge vif.clk);
      cycles++;
      seen = answer_valid(channel);
    end while (!seen && cycles < limit);
  endtask
endclass
