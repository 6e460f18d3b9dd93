// nj_axi_txn: one AXI4 burst of the AXI path bench, with the beat addresses and byte
// lanes computed from the AXI4 rules independently of the design, and the expected
// response.
class nj_axi_txn;
  bit                   is_write;
  logic [7:0]           id;
  logic [31:0]          addr;
  int unsigned          len;  // beats - 1
  int unsigned          size;  // log2 bytes per beat
  nj_pkg::nj_axi_burst_e burst;
  logic [63:0]          data[$];  // write data per beat, or expected read data
  logic [7:0]           strb[$];  // write strobes per beat, or lanes to compare on reads
  nj_pkg::nj_axi_resp_e resp;  // expected B resp, or R resp of every beat
  int unsigned          beat;  // next beat to send or check
  int unsigned          target;  // the region, for statistics

  // Byte address of beat n, AXI4 section A3.4.1.
  function automatic logic [31:0] beat_addr(int unsigned n);
    logic [31:0] nbytes;
    logic [31:0] aligned;
    logic [31:0] wrap_size;
    logic [31:0] wrap_base;
    logic [31:0] a;
    nbytes  = 32'(1) << size;
    aligned = (addr >> size) << size;
    case (burst)
      nj_pkg::AxiBurstFixed: a = addr;
      nj_pkg::AxiBurstWrap: begin
        wrap_size = nbytes * (len + 1);
        wrap_base = (addr / wrap_size) * wrap_size;
        a = wrap_base + ((aligned - wrap_base + n * nbytes) % wrap_size);
      end
      default: a = (n == 0) ? addr : aligned + n * nbytes;
    endcase
    return a;
  endfunction

  // Byte lanes of beat n on a 64-bit bus: from the beat address to the end of its
  // size-aligned container.
  function automatic logic [7:0] beat_lanes(int unsigned n);
    logic [31:0] a;
    logic [7:0]  lanes;
    int unsigned first;
    int unsigned last_lane;
    a = beat_addr(n);
    first = a[2:0];
    last_lane = ((a[2:0] >> size) << size) + (1 << size) - 1;
    lanes = '0;
    for (int unsigned k = first; k <= last_lane; k++) lanes[k] = 1'b1;
    return lanes;
  endfunction
endclass
