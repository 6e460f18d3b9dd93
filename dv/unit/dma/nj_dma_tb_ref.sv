// nj_dma_tb_ref: reference model of the DMA unit bench, written from the DMA chapter.
//
// Holds the expected contents of the TCDM (bytes with a known flag) and of the AXI memory
// (bytes written, bytes left unknown; never-written bytes read the agent's fill pattern),
// the error ranges and uncorrectable TCDM words the bench injects, and computes for each
// descriptor: the refusal cause of a launch (checks in priority order), the failure cause of
// a launched transfer (the first error beat or word in row order: transfers and their beats
// are in order on the single AXI ID), and the memory after it (rows in order, later rows win;
// destinations of failed or aborted transfers become unknown).
class nj_dma_tb_ref #(
    int unsigned B = 64,
    int unsigned TcdmBytes = 131072,
    bit [31:0] Base = 32'h1000_0000
);
  typedef struct {
    bit [31:0] src;
    bit [31:0] dst;
    bit [31:0] len;
    bit [31:0] reps1;
    bit [31:0] ss1;
    bit [31:0] ds1;
    bit [31:0] reps2;
    bit [31:0] ss2;
    bit [31:0] ds2;
  } desc_t;

  typedef struct {
    bit [31:0] lo;
    bit [31:0] hi;
    bit [1:0]  resp;
  } range_t;

  bit [7:0] tcdm[TcdmBytes];
  bit tcdm_known[TcdmBytes];
  bit [7:0] ext[bit [31:0]];
  bit ext_unknown[bit [31:0]];
  range_t ranges[$];
  bit uncorrectable[int unsigned];

  function new();
    for (int i = 0; i < TcdmBytes; i++) tcdm_known[i] = 1'b0;
  endfunction

  static function bit [7:0] fill_byte(bit [31:0] a);
    return nj_axi_mem_cfg::fill_byte(a);
  endfunction

  function bit in_window(bit [31:0] a);
    return a[31:20] == Base[31:20];
  endfunction

  // Launch checks; 0 when the descriptor is accepted.
  function int unsigned check(desc_t d);
    longint slo, shi, dlo, dhi, tlo, thi, alo, ahi;
    bit src_in, dst_in;
    if (d.len == 0 || d.reps1 == 0 || d.reps2 == 0) return 1;
    // Priority 1, 3, 2, 4 (the TCDM side exists only with exactly one side in the window).
    src_in = in_window(d.src);
    dst_in = in_window(d.dst);
    if (src_in == dst_in) return 3;
    if ((src_in ? d.src[19:0] : d.dst[19:0]) >= TcdmBytes) return 2;
    extent(d.src, d, d.ss1, d.ss2, slo, shi);
    extent(d.dst, d, d.ds1, d.ds2, dlo, dhi);
    tlo = src_in ? slo : dlo;
    thi = src_in ? shi : dhi;
    alo = src_in ? dlo : slo;
    ahi = src_in ? dhi : shi;
    if (tlo < longint'(Base) || thi >= longint'(Base) + TcdmBytes) return 4;
    if (alo < 0 || ahi >= 64'h1_0000_0000) return 4;
    if (!(ahi < longint'({Base[31:20], 20'h0}) || alo >= longint'({Base[31:20], 20'h0}) + 64'h10_0000))
      return 4;
    return 0;
  endfunction

  function void extent(bit [31:0] base, desc_t d, bit [31:0] s1, bit [31:0] s2, output longint lo,
                       output longint hi);
    longint a, b;
    a = longint'(d.reps1 - 1) * longint'($signed(s1));
    b = longint'(d.reps2 - 1) * longint'($signed(s2));
    lo = longint'(base) + (a < 0 ? a : 0) + (b < 0 ? b : 0);
    hi = longint'(base) + (a > 0 ? a : 0) + (b > 0 ? b : 0) + longint'(d.len) - 1;
  endfunction

  function bit [1:0] resp_for(bit [31:0] lo, bit [31:0] hi);
    bit [1:0] r = 2'b00;
    foreach (ranges[i]) begin
      if (!(hi < ranges[i].lo || lo > ranges[i].hi)) begin
        if (ranges[i].resp == 2'b11 || r == 2'b00) r = ranges[i].resp;
      end
    end
    return r;
  endfunction

  function bit [31:0] row_src(desc_t d, int unsigned i, int unsigned j);
    return d.src + j * d.ss2 + i * d.ss1;
  endfunction

  function bit [31:0] row_dst(desc_t d, int unsigned i, int unsigned j);
    return d.dst + j * d.ds2 + i * d.ds1;
  endfunction

  // Failure cause of an accepted descriptor: 0, or 5 to 9.
  function int unsigned fail_cause(desc_t d);
    bit to_tcdm;
    to_tcdm = in_window(d.dst);
    for (int unsigned j = 0; j < d.reps2; j++) begin
      for (int unsigned i = 0; i < d.reps1; i++) begin
        bit [31:0] a;
        bit [31:0] lo;
        bit [31:0] hi;
        bit [1:0] r;
        if (to_tcdm) begin
          a = row_src(d, i, j);
        end else begin
          a = row_dst(d, i, j);
          // TCDM words of the source row, in order.
          for (
              bit [31:0] w = row_src(d, i, j) >> 3; w <= (row_src(d, i, j) + d.len - 1) >> 3; w++
          ) begin
            if (uncorrectable.exists(int'(w - (Base >> 3)))) return 9;
          end
        end
        lo = a & ~(B - 1);
        hi = ((a + d.len + B - 1) & ~(B - 1)) - 1;
        r = resp_for(lo, hi);
        if (r == 2'b10) return to_tcdm ? 5 : 7;
        if (r == 2'b11) return to_tcdm ? 6 : 8;
      end
    end
    return 0;
  endfunction

  function bit [7:0] rd(bit [31:0] a, output bit known);
    if (in_window(a)) begin
      known = tcdm_known[a-Base];
      return tcdm[a-Base];
    end
    known = !ext_unknown.exists(a);
    if (ext.exists(a)) return ext[a];
    return fill_byte(a);
  endfunction

  function void wr(bit [31:0] a, bit [7:0] v, bit known);
    if (in_window(a)) begin
      tcdm[a-Base] = v;
      tcdm_known[a-Base] = known;
    end else begin
      ext[a] = v;
      if (known) ext_unknown.delete(a);
      else ext_unknown[a] = 1'b1;
    end
  endfunction

  // Applies a completed transfer; unknown when it failed or may have been cut short.
  function void apply(desc_t d, bit unknown);
    for (int unsigned j = 0; j < d.reps2; j++) begin
      for (int unsigned i = 0; i < d.reps1; i++) begin
        bit [31:0] s = row_src(d, i, j);
        bit [31:0] t = row_dst(d, i, j);
        for (int unsigned k = 0; k < d.len; k++) begin
          bit known;
          bit [7:0] v;
          v = rd(s + k, known);
          wr(t + k, v, known && !unknown);
        end
      end
    end
  endfunction
endclass
