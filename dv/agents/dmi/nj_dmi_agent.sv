// nj_dmi_agent: DMI manager of the test bench (the debugger's transport), driven by the host
// program through the host mailbox (nj_tb_dmi.h: nj_tb_dmi_read, nj_tb_dmi_write).
//
// access(): offers one request (address, op 1 read or 2 write, data) after a random delay of
// 0 to max_delay SoC cycles, holds it stable until req_ready, then waits for the response
// with rsp_ready high (random backpressure of rsp_bp percent) and returns the read data and
// the response code. One request outstanding at a time (doc/debug.rst, Debug Module
// Interface). A request or response not seen within `timeout` SoC cycles is an agent error
// (the test fails). Every access is sampled in a covergroup over register address and op
// (and, for abstract commands, the command type and register class); the same points are
// counted by name for cover_counts.txt. Handshakes are evaluated at the falling edge and
// take effect at the next rising edge, as in the AXI agents.
class nj_dmi_agent;
  virtual nj_dmi_if vif;
  int unsigned max_delay = 2;
  int unsigned rsp_bp = 20;
  int unsigned timeout = 10000;
  int unsigned errors = 0;
  int unsigned accesses = 0;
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

  // One DMI access. op: 1 read, 2 write. Returns the response data and code.
  task automatic access (bit [6:0] addr, bit [1:0] op, bit [31:0] wdata, output bit [31:0] rdata,
                         output bit [1:0] resp);
    int unsigned n = 0;
    rdata = '0;
    resp = 2'b00;
    repeat ($urandom_range(max_delay)) @(posedge vif.clk);
    @(posedge vif.clk);
    vif.req_valid <= 1'b1;
    vif.req_addr <= addr;
    vif.req_op <= op;
    vif.req_data <= wdata;
    do begin
      @(negedge vif.clk);
      n++;
    end while (!vif.req_ready && n < timeout);
    @(posedge vif.clk);
    vif.req_valid <= 1'b0;
    if (n >= timeout) begin
      error($sformatf("request to 0x%02h not accepted", addr));
      return;
    end
    n = 0;
    forever begin
      @(negedge vif.clk);
      n++;
      if (vif.rsp_valid && vif.rsp_ready) break;
      if (n >= timeout) break;
      @(posedge vif.clk);
      vif.rsp_ready <= ($urandom_range(99) >= rsp_bp);
    end
    if (n >= timeout) begin
      error($sformatf("no response to the request to 0x%02h", addr));
      return;
    end
    rdata = vif.rsp_data;
    resp = vif.rsp_resp;
    @(posedge vif.clk);
    vif.rsp_ready <= 1'b1;
    accesses++;
    note_access(addr, op, wdata);
  endtask

  function void dump(int fd);
    foreach (counts[k]) $fdisplay(fd, "%s %0d", k, counts[k]);
  endfunction
endclass
