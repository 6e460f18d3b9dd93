// nj_axi_mem_cfg: settings of one AXI memory agent, read from plusargs with the agent's
// name as prefix (axi_m narrow master, axi_d DMA master):
//   +<name>_lat=<cycles>        least cycles from address handshake to the first R beat or B
//   +<name>_lat_max=<cycles>    latency drawn per burst in [lat, lat_max] (default lat)
//   +<name>_bp=<percent>        chance per cycle of ready low on AW, W, AR and of a gap in
//                               R and B valid; +<name>_bp_<aw|w|b|ar|r>=<percent> per channel
//   +<name>_zero_wait           every ready high, latency 0, no gaps: the first R beat comes
//                               the cycle after the AR handshake, B the cycle after WLAST
//   +<name>_slverr=<lo>:<hi>[,<lo>:<hi>...]  beats touching [lo, hi] get SLVERR (hex byte
//                               addresses; a B response when any beat of the burst does)
//   +<name>_decerr=...          likewise DECERR
//   +<name>_max_out=<n>         outstanding bursts accepted per direction
//   +<name>_reorder=<percent>   chance that a ready R burst of another ID overtakes older ones
//   +<name>_fill                bytes never written read fill_byte(addr), not 0
//   +<name>_max_beats=<n>       protocol check: no burst longer than n beats (default 256)
//   +<name>_full_size           protocol check: every burst has the size of the data bus
class nj_axi_mem_cfg;
  typedef struct {
    bit [31:0] lo;
    bit [31:0] hi;
    bit [1:0]  resp;
  } err_range_t;

  string name;
  int unsigned latency = 4;
  int unsigned latency_max = 4;
  int unsigned bp_aw = 20;
  int unsigned bp_w = 20;
  int unsigned bp_b = 20;
  int unsigned bp_ar = 20;
  int unsigned bp_r = 20;
  bit zero_wait = 0;
  int unsigned max_outstanding = 16;
  int unsigned reorder_percent = 0;
  bit fill = 0;
  int unsigned max_beats = 256;
  bit full_size = 0;
  err_range_t err_ranges[$];

  function new(string name);
    this.name = name;
  endfunction

  // Reads the plusargs; defaults stay where a plusarg is absent.
  function void from_plusargs();
    string s;
    int unsigned v;
    bit lat_max_given = 0;
    if ($value$plusargs({name, "_lat=%d"}, v)) latency = v;
    latency_max = latency;
    if ($value$plusargs({name, "_lat_max=%d"}, v)) begin
      latency_max = v;
      lat_max_given = 1;
    end
    if (latency_max < latency) latency_max = latency;
    if ($value$plusargs({name, "_bp=%d"}, v)) begin
      bp_aw = v;
      bp_w = v;
      bp_b = v;
      bp_ar = v;
      bp_r = v;
    end
    if ($value$plusargs({name, "_bp_aw=%d"}, v)) bp_aw = v;
    if ($value$plusargs({name, "_bp_w=%d"}, v)) bp_w = v;
    if ($value$plusargs({name, "_bp_b=%d"}, v)) bp_b = v;
    if ($value$plusargs({name, "_bp_ar=%d"}, v)) bp_ar = v;
    if ($value$plusargs({name, "_bp_r=%d"}, v)) bp_r = v;
    if ($value$plusargs({name, "_max_out=%d"}, v)) max_outstanding = v;
    if ($value$plusargs({name, "_reorder=%d"}, v)) reorder_percent = v;
    if ($value$plusargs({name, "_max_beats=%d"}, v)) max_beats = v;
    if ($test$plusargs({name, "_fill"})) fill = 1;
    if ($test$plusargs({name, "_full_size"})) full_size = 1;
    if ($value$plusargs({name, "_slverr=%s"}, s)) parse_ranges(s, 2'b10);
    if ($value$plusargs({name, "_decerr=%s"}, s)) parse_ranges(s, 2'b11);
    if ($test$plusargs({name, "_zero_wait"})) begin
      zero_wait = 1;
      latency = 0;
      latency_max = 0;
      bp_aw = 0;
      bp_w = 0;
      bp_b = 0;
      bp_ar = 0;
      bp_r = 0;
    end
  endfunction

  // "lo:hi[,lo:hi...]" in hex.
  function void parse_ranges(string s, bit [1:0] resp);
    int start = 0;
    for (int i = 0; i <= s.len(); i++) begin
      if (i == s.len() || s[i] == ",") begin
        err_range_t r;
        if (parse_range(s.substr(start, i - 1), r.lo, r.hi)) begin
          r.resp = resp;
          err_ranges.push_back(r);
        end
        start = i + 1;
      end
    end
  endfunction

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

  // Response for an access covering [addr, addr + bytes - 1]; DECERR wins over SLVERR.
  function bit [1:0] resp_for(bit [31:0] addr, int unsigned bytes);
    bit [31:0] last;
    bit [1:0] r;
    last = addr + bytes - 1;
    r = 2'b00;
    foreach (err_ranges[i]) begin
      if (!(last < err_ranges[i].lo || addr > err_ranges[i].hi)) begin
        if (err_ranges[i].resp == 2'b11 || r == 2'b00) r = err_ranges[i].resp;
      end
    end
    return r;
  endfunction

  function int unsigned draw_latency();
    return $urandom_range(latency_max, latency);
  endfunction

  // Contents of a byte never written when fill is on (the model uses the same function).
  static function bit [7:0] fill_byte(bit [31:0] addr);
    bit [31:0] h;
    h = addr * 32'h9e37_79b1;
    return h[31:24] ^ addr[7:0];
  endfunction
endclass
