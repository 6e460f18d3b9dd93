// Test shapes: random 2-D and 3-D descriptors (rows of 1 to 3B+ bytes, up to 6 rows and 4
// planes, positive, negative and zero strides on both sides, overlapping source rows and
// overlapping destination rows, where the later row wins), both directions, from random
// ports, in concurrent batches of 12. Also run with TCDM contention (+tcdm_gnt low).

// Places a shape with its lowest byte at area + the bump pointer; returns the base address.
function automatic logic [31:0] place(desc_t d, logic [31:0] s1, logic [31:0] s2,
                                      logic [31:0] area, ref logic [31:0] bump);
  longint lo, hi;
  logic [31:0] base;
  rm.extent(32'h0, d, s1, s2, lo, hi);
  base = area + bump - 32'(lo) + $urandom_range(B - 1);
  bump += 32'(hi - lo) + 2 * B;
  return base;
endfunction

function automatic int rand_stride(int unsigned len);
  case ($urandom_range(4))
    0: return 0;
    1: return int'(len);
    2: return -int'(len) - $urandom_range(2 * B);
    3: return int'($urandom_range(len / 2 + 1));
    default: return int'(len) + $urandom_range(3 * B);
  endcase
endfunction

task automatic test_shapes();
  int unsigned batches;
  if (!$value$plusargs("batches=%d", batches)) batches = 20;
  for (int unsigned b = 0; b < batches; b++) begin
    logic [31:0] tbump = 0;
    logic [31:0] ebump = 0;
    xs.delete();
    for (int unsigned k = 0; k < 12; k++) begin
      desc_t d;
      bit to_tcdm;
      d.len = $urandom_range(3 * B + 7, 1);
      d.reps1 = $urandom_range(6, 1);
      d.reps2 = $urandom_range(4, 1);
      d.ss1 = rand_stride(d.len);
      d.ds1 = rand_stride(d.len);
      d.ss2 = rand_stride(d.len * d.reps1);
      d.ds2 = rand_stride(d.len * d.reps1);
      to_tcdm = $urandom_range(1);
      if (to_tcdm) begin
        d.src = ExtSrc + 32'h1_0000 * k + $urandom_range(32'h8000) + 32'h8000;
        d.dst = place(d, d.ds1, d.ds2, TcdmDst, tbump);
      end else begin
        d.src = TcdmSrc + TcdmBytes / 4 + $urandom_range(B - 1);
        d.dst = place(d, d.ds1, d.ds2, ExtDst, ebump);
      end
      if (tbump > TcdmBytes / 2 - 4 * B) break;
      xs.push_back(mk(rand_port(), d));
    end
    run_batch(1'b1, $sformatf("shapes batch %0d", b));
  end
endtask
