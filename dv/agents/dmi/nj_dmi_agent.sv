// nj_dmi_agent: DMI manager of the test bench (the debugger's transport), driven by the host
// program through the host mailbox (nj_tb_dmi.h: nj_tb_dmi_read, nj_tb_dmi_write).
//
// access(): offers one request (address, op 1 read or 2 write, data) after a random delay of
// 0 to max_delay SoC cycles, holds it stable until req_ready, then waits for the response
// with rsp_ready high (random backpressure of rsp_bp percent) and returns the read data and
// the response code; access() has one request outstanding at a time (doc/debug.rst, Debug Module
// Interface). A request or response not seen within `timeout` SoC cycles is an agent error
// (the test fails). Every access is sampled in a covergroup over register address and op
// (and, for abstract commands, the command type and register class); the same points are
// counted by name for cover_counts.txt. Handshakes are evaluated at the falling edge and
// take effect at the next rising edge, as in the AXI agents.
//
// access_seq(): several accesses back to back (each request offered in the cycle after the
// previous one was accepted, responses taken in order), so a debugger's access can arrive
// while an abstract command runs (abstractcs.busy, cmderr 1). post_write(): a write issued
// in the background after a delay, while the host program goes on with other traffic.
class nj_dmi_agent;
  virtual nj_dmi_if vif;
  int unsigned max_delay = 2;
  int unsigned rsp_bp = 20;
  int unsigned timeout = 10000;
  int unsigned errors = 0;
  int unsigned accesses = 0;
  bit posted_busy = 0;
  int unsigned counts[string];

  // Register addresses of the debug module (doc/debug.rst, Debug Module registers).
  localparam bit [6:0] AddrData0 = 7'h04;
  localparam bit [6:0] AddrData1 = 7'h05;
  localparam bit [6:0] AddrDmcontrol = 7'h10;
  localparam bit [6:0] AddrDmstatus = 7'h11;
  localparam bit [6:0] AddrHartinfo = 7'h12;
  localparam bit [6:0] AddrAbstractcs = 7'h16;
  localparam bit [6:0] AddrCommand = 7'h17;
  localparam bit [6:0] AddrHaltsum0 = 7'h40;

  covergroup cg_access with function sample (bit [6:0] addr, bit [1:0] op);
    cp_addr: coverpoint addr {
      bins data0 = {AddrData0};
      bins data1 = {AddrData1};
      bins dmcontrol = {AddrDmcontrol};
      bins dmstatus = {AddrDmstatus};
      bins hartinfo = {AddrHartinfo};
      bins abstractcs = {AddrAbstractcs};
      bins command = {AddrCommand};
      bins haltsum0 = {AddrHaltsum0};
      bins unmapped = default;
    }
    cp_op: coverpoint op {bins nop = {0}; bins read = {1}; bins write = {2};}
    x_addr_op: cross cp_addr, cp_op;
  endgroup

  covergroup cg_command with function sample (
      bit [7:0] cmdtype, bit [15:0] regno, bit [2:0] aarsize, bit write
  );
    cp_type: coverpoint cmdtype {bins access_reg = {0}; bins other = {[1 : 255]};}
    cp_class: coverpoint regno {
      bins csr = {[16'h0000 : 16'h0fff]};
      bins gpr = {[16'h1000 : 16'h101f]};
      bins fpr = {[16'h1020 : 16'h103f]};
      bins none = {[16'h1040 : 16'hffff]};
    }
    cp_size: coverpoint aarsize {bins w32 = {2}; bins w64 = {3}; bins other = default;}
    cp_write: coverpoint write;
    x_class_write: cross cp_class, cp_write;
  endgroup

  function new(virtual nj_dmi_if vif);
    int unsigned v;
    this.vif = vif;
    cg_access = new();
    cg_command = new();
    if ($value$plusargs("dmi_delay=%d", v)) max_delay = v;
    if ($value$plusargs("dmi_rsp_bp=%d", v)) rsp_bp = v;
    vif.req_valid = 1'b0;
    vif.req_addr = '0;
    vif.req_op = '0;
    vif.req_data = '0;
    vif.rsp_ready = 1'b1;
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 10) $display("DMI AGENT ERROR: %s", msg);
  endfunction

  function void hit(string point);
    if (counts.exists(point)) counts[point]++;
    else counts[point] = 1;
  endfunction

  function string addr_name(bit [6:0] addr);
    case (addr)
      AddrData0: return "data0";
      AddrData1: return "data1";
      AddrDmcontrol: return "dmcontrol";
      AddrDmstatus: return "dmstatus";
      AddrHartinfo: return "hartinfo";
      AddrAbstractcs: return "abstractcs";
      AddrCommand: return "command";
      AddrHaltsum0: return "haltsum0";
      default: return "unmapped";
    endcase
  endfunction

  function void note_access(bit [6:0] addr, bit [1:0] op, bit [31:0] data);
    string ops;
    cg_access.sample(addr, op);
    ops = (op == 2'd1) ? "read" : (op == 2'd2) ? "write" : "nop";
    hit($sformatf("dmi.%s.%s", addr_name(addr), ops));
    if (addr == AddrCommand && op == 2'd2) begin
      cg_command.sample(data[31:24], data[15:0], data[22:20], data[16]);
      if (data[31:24] != 0) hit("dmi.command.unsupported_type");
      else if (data[15:0] < 16'h1000) hit($sformatf("dmi.command.csr.%s", data[16] ? "w" : "r"));
      else if (data[15:0] < 16'h1020) hit($sformatf("dmi.command.gpr.%s", data[16] ? "w" : "r"));
      else if (data[15:0] < 16'h1040) begin
        int unsigned bits = (data[22:20] == 3) ? 64 : 32;
        hit($sformatf("dmi.command.fpr%0d.%s", bits, data[16] ? "w" : "r"));
      end else hit("dmi.command.no_register");
    end
  endfunction

  // Offers one request (valid from the next rising edge) and holds it until accepted.
  // With keep_valid the caller drives the next request right after the handshake.
  task automatic offer(bit [6:0] addr, bit [1:0] op, bit [31:0] wdata, bit keep_valid,
                       output bit ok);
    int unsigned n = 0;
    @(posedge vif.clk);
    vif.req_valid <= 1'b1;
    vif.req_addr <= addr;
    vif.req_op <= op;
    vif.req_data <= wdata;
    do begin
      @(negedge vif.clk);
      n++;
    end while (!vif.req_ready && n < timeout);
    ok = (n < timeout);
    if (!keep_valid || !ok) begin
      @(posedge vif.clk);
      vif.req_valid <= 1'b0;
    end
    if (!ok) error($sformatf("request to 0x%02h not accepted", addr));
  endtask

  // Takes one response (random rsp_ready gaps).
  task automatic take(bit [6:0] addr, output bit [31:0] rdata, output bit [1:0] resp,
                      output bit ok);
    int unsigned n = 0;
    rdata = '0;
    resp = 2'b00;
    forever begin
      @(negedge vif.clk);
      n++;
      if (vif.rsp_valid && vif.rsp_ready) break;
      if (n >= timeout) break;
      @(posedge vif.clk);
      vif.rsp_ready <= ($urandom_range(99) >= rsp_bp);
    end
    ok = (n < timeout);
    if (!ok) begin
      error($sformatf("no response to the request to 0x%02h", addr));
      return;
    end
    rdata = vif.rsp_data;
    resp = vif.rsp_resp;
    @(posedge vif.clk);
    vif.rsp_ready <= 1'b1;
  endtask

  // One DMI access. op: 1 read, 2 write. Returns the response data and code.
  task automatic access (bit [6:0] addr, bit [1:0] op, bit [31:0] wdata, output bit [31:0] rdata,
                         output bit [1:0] resp);
    bit ok;
    rdata = '0;
    resp = 2'b00;
    while (posted_busy) @(posedge vif.clk);
    repeat ($urandom_range(max_delay)) @(posedge vif.clk);
    offer(addr, op, wdata, 1'b0, ok);
    if (!ok) return;
    take(addr, rdata, resp, ok);
    if (!ok) return;
    accesses++;
    note_access(addr, op, wdata);
  endtask

  // Back-to-back accesses: each request is offered in the cycle after the previous one was
  // accepted (no delay, without waiting for its response), so a request can reach the debug
  // module while the previous one is still being answered or while an abstract command it
  // started runs. Responses are taken in order; returns the last response's data and the OR
  // of the response codes.
  task automatic access_seq(bit [6:0] addrs[], bit [1:0] ops[], bit [31:0] wdatas[],
                            output bit [31:0] rdata, output bit [1:0] resp);
    bit ok_req = 1'b1;
    bit [1:0] resp_all = 2'b00;
    bit [31:0] rd_last = '0;
    while (posted_busy) @(posedge vif.clk);
    fork
      begin
        for (int i = 0; i < addrs.size() && ok_req; i++) begin
          offer(addrs[i], ops[i], wdatas[i], i + 1 < addrs.size(), ok_req);
        end
      end
      begin
        for (int i = 0; i < addrs.size(); i++) begin
          bit [31:0] rd;
          bit [1:0] rs;
          bit ok;
          take(addrs[i], rd, rs, ok);
          if (!ok) break;
          rd_last = rd;
          resp_all |= rs;
          accesses++;
          note_access(addrs[i], ops[i], wdatas[i]);
        end
      end
    join
    if (addrs.size() > 1) hit("dmi.back_to_back");
    rdata = rd_last;
    resp = resp_all;
  endtask

  // A write issued in the background after delay SoC cycles (the host program continues at
  // once, e.g. with host accesses that are in flight when the write takes effect). Later
  // accesses wait until it has completed.
  task automatic post_write(bit [6:0] addr, bit [31:0] wdata, int unsigned delay);
    posted_busy = 1;
    fork
      begin
        bit [31:0] rd;
        bit [1:0] rs;
        bit ok;
        repeat (delay) @(posedge vif.clk);
        offer(addr, 2'd2, wdata, 1'b0, ok);
        if (ok) take(addr, rd, rs, ok);
        if (ok) begin
          accesses++;
          note_access(addr, 2'd2, wdata);
          if (rs != 0) error($sformatf("posted write to 0x%02h: response %0d", addr, rs));
        end
        posted_busy = 0;
      end
    join_none
  endtask

  function void dump(int fd);
    foreach (counts[k]) $fdisplay(fd, "%s %0d", k, counts[k]);
  endfunction
endclass
