// Reference of the indirect-stream bench, written from the stream chapter (included in
// tb_stream_indirect). A job is expanded at its launch into the TCDM accesses it must make
// (data reads and writes in element order, index words in walk order) and the elements the
// FP side must pop; the data of every element is taken from the memory model then (the
// read regions are never written while a job runs).

typedef struct {
  bit          write;
  int          dims;
  logic [31:0] base;
  int          rep;
  logic [31:0] bound[4];
  logic [31:0] stride[4];
  logic [31:0] idx_cfg;    // raw value written to idx_cfg
  logic [31:0] data_base;
} job_t;

typedef struct {
  logic [15:0] waddr;
  bit          we;
  bit          half;  // FP32 element: upper half of the word
  int          job;
  int          k;
} exp_acc_t;

typedef struct {
  logic [15:0] waddr;
  int          job;
} idx_fetch_t;

typedef struct {
  logic [63:0] data;
  bit          err;
  int          job;
  int          k;
} exp_pop_t;

typedef struct {
  int          job;
  int          k;
  logic [63:0] data;
} wpush_t;

typedef struct {
  bit write;
  int count;  // pops (read job) or reservations (write job) left
  int job;
} work_t;

typedef struct {
  int     job;
  int     k;
  longint due;
} push_pend_t;

// Outcome of the expansion of one job.
typedef struct {
  int elems;        // elements the job delivers or takes (the whole walk)
  int good;         // elements accessed
  int err_elems;    // error elements (indirect)
  bit cfg_err;      // the job ends at a configuration error
  int cfg_err_at;   // element of the configuration error
  int idx_words;    // index fetches
} exp_sum_t;

class sidx_unit;
  exp_acc_t exp_acc[$];
  idx_fetch_t exp_idx[$];
  exp_pop_t exp_pop[$];
  wpush_t wpush[$];
  work_t work[$];
  push_pend_t push_pend[$];
  int push_k[int];        // write job -> next element pushed
  int discard_from[int];  // write job -> first element discarded by a configuration error
  int port_expect = 0;
  bit hold = 1'b0;
  bit check_drained = 1'b1;
  int pop_pct = 100;
  int pop_limit = 32'h7fff_ffff;  // the FP side stops popping at this count
  int reserve_pct = 100;
  int push_delay_min = 1;
  int push_delay_max = 6;
  bit flush_on_err = 1'b1;  // the FP subsystem's abort after a popped error element
  bit flush_req = 1'b0;
  bit stale_own = 1'b0;
  bit stale_lend = 1'b0;
  nj_pkg::nj_tcdm_req_t stale_own_req;
  nj_pkg::nj_tcdm_req_t stale_lend_req;
  int stale_grants = 0;
  int idx_own = 0;
  int idx_lend = 0;
  int data_grants = 0;
  int writes = 0;
  int pops = 0;
  int err_pops = 0;
  int exp_wr_err = 0;
  int wr_err_cnt = 0;
  bit wr_err_open = 1'b0;  // a flush cancelled write jobs: at most exp_wr_err pulses
  int wr_inflight = 0;
  int jobs = 0;
  longint idx_gnt_cyc = -10;
  longint first_pop_cyc = -1;
  longint last_pop_cyc = -1;
  int pops_mark = 0;

  function bit empty();
    return work.size() == 0 && exp_acc.size() == 0 && exp_pop.size() == 0 &&
        exp_idx.size() == 0 && push_pend.size() == 0 && wr_inflight == 0;
  endfunction

  function void clear();
    exp_acc.delete();
    exp_idx.delete();
    exp_pop.delete();
    wpush.delete();
    work.delete();
    push_pend.delete();
  endfunction
endclass

sidx_unit u[N];
int next_job = 0;

function automatic bit elem_bad(logic [31:0] a);
  return (a < TcdmBase) || (a >= TcdmBase + TcdmBytes) || ((a % ElemBytes) != 0);
endfunction

function automatic logic [15:0] waddr_of(logic [31:0] a);
  return a[18:3];
endfunction

function automatic logic [63:0] word_at(logic [31:0] a);
  return u_mem.mem[waddr_of(a)];
endfunction

function automatic bit word_err(logic [31:0] a);
  return u_mem.err_word[waddr_of(a)];
endfunction

function automatic int total_elems(job_t j);
  int t;
  t = 1;
  for (int d = 0; d < j.dims; d++) t *= int'(j.bound[d]) + 1;
  return t;
endfunction

// Expands job j of unit n into the unit's expectation queues (stream chapter: affine walk,
// indirect mode, errors). Returns the summary.
function automatic exp_sum_t expand(int n, job_t j, int id);
  exp_sum_t s;
  int cnt[4];
  bit indirect;
  int size;
  int ibytes;
  int shift;
  bit launch_bad;
  logic [31:0] a;
  logic [15:0] prev_word;
  bit have_word;
  s = '{default: 0};
  s.elems = total_elems(j);
  indirect = j.idx_cfg[8];
  size = int'(j.idx_cfg[1:0]);
  ibytes = 1 << size;
  shift = int'(j.idx_cfg[6:4]);
  launch_bad = indirect && (size == 3 || !Cfg.StreamIdxSizes[size] || j.dims > 2);
  have_word = 1'b0;
  prev_word = '0;
  for (int d = 0; d < 4; d++) cnt[d] = 0;
  for (int k = 0; k < s.elems; k++) begin
    logic [63:0] w;
    logic [63:0] data;
    logic [31:0] ea;
    bit err;
    a = j.base;
    for (int d = 0; d < j.dims; d++) a = a + 32'(cnt[d]) * j.stride[d];
    err = 1'b0;
    if (!indirect) begin
      if (elem_bad(a)) begin
        s.cfg_err = 1'b1;
        s.cfg_err_at = k;
        break;
      end
      ea = a;
    end else begin
      longint unsigned idx;
      longint unsigned ex;
      if (launch_bad || a < TcdmBase || a >= TcdmBase + TcdmBytes || (a % ibytes) != 0) begin
        s.cfg_err = 1'b1;
        s.cfg_err_at = k;
        break;
      end
      if (!have_word || waddr_of(a) != prev_word) begin
        u[n].exp_idx.push_back('{waddr: waddr_of(a), job: id});
        s.idx_words++;
      end
      have_word = 1'b1;
      prev_word = waddr_of(a);
      w = word_at(a);
      case (size)
        0: idx = longint'(w[a[2:0]*8+:8]);
        1: idx = longint'(w[a[2:1]*16+:16]);
        default: idx = longint'(w[a[2]*32+:32]);
      endcase
      ex = longint'(j.data_base) + (idx << shift);
      ea = ex[31:0];
      if (word_err(a) || ex >= 64'h1_0000_0000 || elem_bad(ea)) err = 1'b1;
    end
    if (err) begin
      s.err_elems++;
      if (j.write) u[n].exp_wr_err++;
      else begin
        for (int r = 0; r <= j.rep; r++) begin
          u[n].exp_pop.push_back('{data: '0, err: 1'b1, job: id, k: k});
        end
      end
    end else begin
      s.good++;
      u[n].exp_acc.push_back('{waddr: waddr_of(ea), we: j.write, half: ea[2], job: id, k: k});
      if (!j.write) begin
        w = word_at(ea);
        data = (Flen == 32) ? {32'h0, (ea[2] ? w[63:32] : w[31:0])} : w;
        for (int r = 0; r <= j.rep; r++) begin
          u[n].exp_pop.push_back('{data: data, err: word_err(ea), job: id, k: k});
        end
      end
    end
    for (int d = 0; d < j.dims; d++) begin
      if (cnt[d] < int'(j.bound[d])) begin
        cnt[d]++;
        break;
      end
      cnt[d] = 0;
    end
  end
  // A read job ends with one error entry at a configuration error (its first delivery ends
  // the consumer's work: the FP subsystem aborts).
  if (s.cfg_err && !j.write) begin
    u[n].exp_pop.push_back('{data: '0, err: 1'b1, job: id, k: s.cfg_err_at});
  end
  return s;
endfunction

exp_sum_t last_sum;

// Called when the launch write is accepted (before the rising edge that takes it).
function automatic int model_launch(int n, job_t j);
  int id;
  exp_sum_t s;
  id = next_job++;
  s = expand(n, j, id);
  last_sum = s;
  u[n].jobs++;
  if (j.write) begin
    u[n].discard_from[id] = s.cfg_err ? s.cfg_err_at : s.elems;
    u[n].push_k[id] = 0;
    u[n].work.push_back('{write: 1'b1, count: s.elems, job: id});
  end else begin
    int pops;
    pops = (s.cfg_err ? s.cfg_err_at : s.elems) * (j.rep + 1) + (s.cfg_err ? 1 : 0);
    // elements of a read job that the consumer pops: all of them (error entries included)
    u[n].work.push_back('{write: 1'b0, count: pops, job: id});
  end
  return id;
endfunction

// Writes already granted are still acknowledged (wr_inflight keeps them). A flush that
// cancels a write job makes the count of its error elements' wr_err_o pulses open.
function automatic void model_flush(int n);
  foreach (u[n].work[i]) if (u[n].work[i].write) u[n].wr_err_open = 1'b1;
  if (u[n].push_pend.size() != 0 || u[n].wpush.size() != 0) u[n].wr_err_open = 1'b1;
  u[n].clear();
endfunction

function automatic void final_checks();
  for (int n = 0; n < N; n++) begin
    if (u[n].wr_err_open ? (u[n].wr_err_cnt > u[n].exp_wr_err) :
                           (u[n].wr_err_cnt != u[n].exp_wr_err)) begin
      fail($sformatf("unit %0d: %0d wr_err_o pulses, expected %0d", n, u[n].wr_err_cnt,
                     u[n].exp_wr_err));
    end
    // A concatenated format string goes through $sformatf: Verilator's $display prints it
    // as a number.
    $display("%s", $sformatf(
             {"unit %0d: %0d jobs, %0d data accesses, %0d writes, %0d index fetches (%0d own ",
              "port, %0d partner port), %0d pops (%0d error entries), %0d requests granted ",
              "after a flush"},
             n, u[n].jobs, u[n].data_grants, u[n].writes, u[n].idx_own + u[n].idx_lend,
             u[n].idx_own, u[n].idx_lend, u[n].pops, u[n].err_pops, u[n].stale_grants));
  end
  $display("TCDM model: %0d bank conflicts", u_mem.conflicts);
endfunction

// ---------------------------------------------------------------------------------------
// Job generators
// ---------------------------------------------------------------------------------------
function automatic logic [31:0] idx_base_of(int n);
  return TcdmBase + 32'(n) * RegionBytes;
endfunction

function automatic logic [31:0] wr_base_of(int n);
  return TcdmBase + TcdmBytes / 4 + 32'(n) * RegionBytes;
endfunction

function automatic logic [31:0] idx_cfg_of(int size, int shift);
  return IdxIndirect | (32'(shift) << 4) | 32'(size);
endfunction

function automatic int log2_elem();
  return (ElemBytes == 8) ? 3 : 2;
endfunction

// Writes an index value into the memory model (bench set-up, before any launch).
function automatic void put_index(logic [31:0] a, int size, longint unsigned v);
  logic [15:0] w;
  w = waddr_of(a);
  case (size)
    0: u_mem.mem[w][a[2:0]*8+:8] = v[7:0];
    1: u_mem.mem[w][a[2:1]*16+:16] = v[15:0];
    default: u_mem.mem[w][a[2]*32+:32] = v[31:0];
  endcase
endfunction

// Largest index whose element lies in the region of `bytes` bytes at data_base.
function automatic longint unsigned max_index(int size, int shift, logic [31:0] bytes);
  longint unsigned m;
  m = (longint'(bytes) - ElemBytes) >> shift;
  if (size == 0 && m > 255) m = 255;
  if (size == 1 && m > 65535) m = 65535;
  return m;
endfunction

// An indirect job of unit n over a fresh index array in the upper half of the unit's index
// region (area 1: its second half, for a job queued behind one in area 0 of at most a
// quarter of the region): count indices in walk order (1-D, or 2-D when rows > 1: dimension 0 walks
// count / rows indices with stride ibytes * step, dimension 1 the rows), values in range
// except bad_pct percent of them. Bad indices: for a gather, beyond the top of the TCDM
// (data_base then lies near the top) or, with 32-bit indices, past 2^32; for a scatter
// with 32-bit indices past 2^32, with 8- or 16-bit indices odd under a SHIFT one below
// log2(Flen/8) (misaligned). Writes the indices into the memory model and returns the job.
function automatic job_t make_indirect(int n, bit write, int size, int count, int rows,
                                       int bad_pct, int rep, int offset = -1, int step = 1,
                                       int max_idx = -1, int area = 0);
  job_t j;
  int ibytes;
  int cols;
  int shift;
  logic [31:0] region;
  logic [31:0] dbase;
  longint unsigned maxi;
  ibytes = 1 << size;
  shift = log2_elem();
  if (write && bad_pct > 0 && size != 2) shift = log2_elem() - 1;
  cols = (rows > 1) ? count / rows : count;
  if (offset < 0) offset = int'(rng_test.urange(15)) * ibytes;  // first word partly used
  offset = offset % 64;
  j.write = write;
  j.rep = write ? 0 : rep;
  j.dims = (rows > 1) ? 2 : 1;
  j.base = idx_base_of(n) + RegionBytes / 2 + 32'(area) * (RegionBytes / 4) + 32'(offset);
  for (int d = 0; d < 4; d++) begin
    j.bound[d] = '0;
    j.stride[d] = '0;
  end
  j.bound[0] = 32'(cols - 1);
  j.stride[0] = 32'(ibytes * step);
  if (rows > 1) begin
    j.bound[1] = 32'(rows - 1);
    j.stride[1] = 32'(cols * ibytes * step);
  end
  j.idx_cfg = idx_cfg_of(size, shift);
  if (write) begin
    region = RegionBytes;
    dbase = wr_base_of(n);
  end else if (bad_pct > 0 && size != 2) begin
    region = 32'(ElemBytes * (16 + rng_test.urange(48)));
    dbase = TcdmBase + TcdmBytes - region;
  end else begin
    logic [31:0] off;
    off = 32'(rng_test.urange(int'(RdBytes / 2) / 8)) * 8;
    region = RdBytes - off;
    dbase = TcdmBase + RdOffset + off;
  end
  j.data_base = dbase;
  maxi = max_index(size, shift, region);
  if (max_idx >= 0 && longint'(max_idx) < maxi) maxi = longint'(max_idx);
  if (32'(offset + count * ibytes * step) > RegionBytes / 2 - 32'(area) * (RegionBytes / 4)) begin
    fail("make_indirect: index array larger than the region");
  end
  for (int k = 0; k < cols * rows; k++) begin
    logic [31:0] a;
    longint unsigned v;
    a = j.base + 32'((k % cols) * ibytes * step) + 32'((k / cols) * cols * ibytes * step);
    v = longint'(rng_test.urandom()) % (maxi + 1);
    if (bad_pct > 0 && rng_test.urange(99) < bad_pct) begin
      if (size == 2) v = 64'hffff_fff0 + longint'(rng_test.urange(15));
      else if (!write)
        v = maxi + 1 + longint'(rng_test.urange(size == 0 ? int'(254 - maxi) : 1000));
      else v = ((v | 1) > maxi) ? (v - 1) | 1 : (v | 1);
    end
    put_index(a, size, v);
  end
  return j;
endfunction

// Fills the lower half of unit n's index region for random gathers: every 4-byte group is
// {x, y, 0, 0} with y < 8, so that an 8-, 16- or 32-bit view of any aligned address is an
// index below 2048, in range under SHIFT log2(Flen/8) for a data base in the lower half of
// the read region. Some groups get 0xff in a high byte (out of range in a 32-bit view).
function automatic void fill_gather_indices(int n);
  for (int a = 0; a < int'(RegionBytes / 2); a += 4) begin
    logic [31:0] v;
    v = {8'h0, 8'h0, 8'(rng_test.urange(7)), 8'(rng_test.urandom())};
    if (rng_test.urange(99) < 2) v[31:24] = 8'hff;
    put_index(idx_base_of(n) + 32'(a), 2, longint'(v));
  end
endfunction

// A random gather of unit n over the lower half of its index region: random index size,
// SHIFT (mostly log2(Flen/8)), 1-D or 2-D walk with any strides inside the half (words
// revisited, negative strides), data base in the read region (sometimes misaligned),
// repeat, and now and then a configuration error (index size 3, more than two dimensions,
// an index address leaving the TCDM or misaligned).
function automatic job_t rand_gather(int n, int max_elems = 40);
  job_t j;
  int size;
  int ibytes;
  int shift;
  int total;
  longint lo;
  longint hi;
  longint span;
  logic [31:0] half;
  half = RegionBytes / 2;
  size = int'(rng_test.urange(2));
  if (rng_test.urange(99) < 3) size = 3;
  ibytes = 1 << (size == 3 ? 0 : size);
  shift = (rng_test.urange(99) < 85) ? log2_elem() : int'(rng_test.urange(7));
  j.write = 1'b0;
  j.rep = (rng_test.urange(3) == 0) ? int'(rng_test.urange(3)) : 0;
  j.dims = (rng_test.urange(1) == 0) ? 1 : 2;
  if (Dims > 2 && rng_test.urange(99) < 3) j.dims = 3;
  do begin
    total = 1;
    for (int d = 0; d < 4; d++) begin
      j.bound[d] = (d < j.dims) ? 32'(rng_test.urange(j.dims == 1 ? 31 : 7)) : '0;
      j.stride[d] = '0;
      total *= (d < j.dims) ? int'(j.bound[d]) + 1 : 1;
    end
  end while (total > max_elems);
  lo = 0;
  hi = 0;
  for (int d = 0; d < j.dims; d++) begin
    case (rng_test.urange(5))
      0: j.stride[d] = 32'(ibytes);
      1: j.stride[d] = -32'(ibytes);
      2: j.stride[d] = '0;
      default: j.stride[d] = 32'((int'(rng_test.urange(32)) - 16) * ibytes);
    endcase
    span = longint'(signed'(j.stride[d])) * longint'(j.bound[d]);
    if (span < 0) lo += span;
    else hi += span;
  end
  j.base = idx_base_of(n) + 32'(-lo) +
      32'(rng_test.urange(int'((longint'(half) - (hi - lo)) / ibytes) - 1) * ibytes);
  if (rng_test.urange(99) < 3) j.base = j.base + 1;  // misaligned index address
  if (rng_test.urange(99) < 2) j.base = TcdmBase - 32'(ibytes);  // below the TCDM
  j.idx_cfg = idx_cfg_of(size, shift) | (rng_test.urange(1) ? 32'hfe00_0e88 : 32'h0);
  j.data_base = TcdmBase + RdOffset + 32'(rng_test.urange(int'(RdBytes / 2) / 8 - 1)) * 8;
  if (rng_test.urange(99) < 3) j.data_base = j.data_base + 4;
  return j;
endfunction

// Affine read job of unit n over the read-data region (a busy partner's traffic).
function automatic job_t make_affine_read(int n, int count);
  job_t j;
  logic [31:0] off;
  j.write = 1'b0;
  j.rep = 0;
  j.dims = 1;
  off = 32'(rng_test.urange(int'(RdBytes / 4) / 8)) * 8;
  j.base = TcdmBase + RdOffset + off;
  for (int d = 0; d < 4; d++) begin
    j.bound[d] = '0;
    j.stride[d] = '0;
  end
  j.bound[0] = 32'(count - 1);
  j.stride[0] = 32'(ElemBytes);
  j.idx_cfg = '0;
  j.data_base = 32'(rng_test.urandom());
  return j;
endfunction
