// nj_axi_mem_cfg: settings of one AXI memory agent, read from plusargs with the agent's
// name as prefix:
//   +<name>_lat=<cycles>        cycles from address handshake to the first R beat or B
//   +<name>_bp=<percent>        chance per cycle of ready low on AW, W, AR and of a gap in
//                               R and B valid (0: zero-wait memory)
//   +<name>_slverr=<lo>:<hi>    bursts touching [lo, hi] get SLVERR (hex byte addresses)
//   +<name>_decerr=<lo>:<hi>    likewise DECERR
//   +<name>_max_out=<n>         outstanding bursts accepted per direction
class nj_axi_mem_cfg;
  string name;
  int unsigned latency = 4;
  int unsigned bp_percent = 20;
  int unsigned max_outstanding = 16;
  bit slverr_en = 0;
  bit [31:0] slverr_lo = '0;
  bit [31:0] slverr_hi = '0;
  bit decerr_en = 0;
  bit [31:0] decerr_lo = '0;
  bit [31:0] decerr_hi = '0;

  function new(string name);
    this.name = name;
  endfunction

  // Reads the plusargs; defaults stay where a plusarg is absent.
  function void from_plusargs();
    string s;
    int unsigned v;
    if ($value$plusargs({name, "_lat=%d"}, v)) latency = v;
    if ($value$plusargs({name, "_bp=%d"}, v)) bp_percent = v;
    if ($value$plusargs({name, "_max_out=%d"}, v)) max_outstanding = v;
    if ($value$plusargs({name, "_slverr=%s"}, s)) begin
      slverr_en = parse_range(s, slverr_lo, slverr_hi);
    end
    if ($value$plusargs({name, "_decerr=%s"}, s)) begin
      decerr_en = parse_range(s, decerr_lo, decerr_hi);
    end
  endfunction

  // "lo:hi" in hex.
  function bit parse_range(string s, output bit [31:0] lo, output bit [31:0] hi);
    int colon = -1;
    lo = '0;
    hi = '0;
    for (int i = 0; i < s.len(); i++) begin
      if (s[i] == ":") colon = i;
    end
    if (colon < 0) return 0;
    lo = s.substr(0, colon - 1).atohex();
    hi = s.substr(colon + 1, s.len() - 1).atohex();
    return 1;
  endfunction

  // Response for a burst covering [addr, addr + bytes - 1].
  function bit [1:0] resp_for(bit [31:0] addr, int unsigned bytes);
    bit [31:0] last;
    last = addr + bytes - 1;
    if (decerr_en && !(last < decerr_lo || addr > decerr_hi)) return 2'b11;
    if (slverr_en && !(last < slverr_lo || addr > slverr_hi)) return 2'b10;
    return 2'b00;
  endfunction
endclass
