// Test errors: SLVERR and DECERR on R and on B at the first, a middle and the last beat of a
// burst (ranges of the memory agent), and an uncorrectable TCDM word read for an AXI write
// at the first, a middle and the last word of a transfer. Each failing transfer is followed
// in the same batch by good ones: the failure has its cause, raises IRQ_STATUS.err and
// evt_err_o, and the queue continues. AXI stays legal while the failed transfer drains.

function automatic void add_range(logic [31:0] lo, logic [31:0] hi, logic [1:0] resp);
  nj_axi_mem_cfg::err_range_t r;
  ref_t::range_t q;
  r.lo = lo;
  r.hi = hi;
  r.resp = resp;
  agent.cfg.err_ranges.push_back(r);
  q.lo = lo;
  q.hi = hi;
  q.resp = resp;
  rm.ranges.push_back(q);
endfunction

task automatic test_errors();
  // Multi-burst rows: three 4 KiB pages; beat index 0, middle, last of the middle burst.
  logic [31:0] pos[3];
  int unsigned len = 3 * 4096;
  if (len > TcdmBytes / 4) len = TcdmBytes / 4;
  pos[0] = 32'h1000;
  pos[1] = 32'h1000 + 32'h800;
  pos[2] = 32'h1fff;
  for (int unsigned k = 0; k < 3; k++) begin
    for (int unsigned dir = 0; dir < 2; dir++) begin
      for (int unsigned resp = 2; resp <= 3; resp++) begin
        logic [31:0] region;
        xs.delete();
        region = 32'h0010_0000 * (1 + k * 4 + dir * 2 + resp - 2);
        if (dir == 0) begin
          add_range(ExtSrc + region + pos[k], ExtSrc + region + pos[k], 2'(resp));
          xs.push_back(mk(rand_port(), desc(TcdmDst + 7, ExtSrc + region + 3, len)));
          xs.push_back(mk(rand_port(), desc(TcdmDst + len + 64, ExtSrc + region + 32'h8000, 300)));
        end else begin
          add_range(ExtDst + region + pos[k], ExtDst + region + pos[k], 2'(resp));
          xs.push_back(mk(rand_port(), desc(ExtDst + region + 5, TcdmSrc + 1, len)));
          xs.push_back(mk(rand_port(), desc(ExtDst + region + 32'h8000, TcdmSrc + 9, 300)));
        end
        xs.push_back(mk(rand_port(), desc(TcdmDst + len + 512, ExtSrc + 32'h7000, 200)));
        run_batch(1'b0, $sformatf("error %s resp %0d beat %0d", dir ? "B" : "R", resp, k));
      end
    end
  end
  // Uncorrectable TCDM words under a TCDM-to-AXI transfer: first, middle, last word.
  for (int unsigned k = 0; k < 3; k++) begin
    logic [31:0] src = TcdmSrc + 32'h2000 + 3;
    int unsigned tl = 1000;
    int unsigned w;
    xs.delete();
    w = (k == 0) ? (src - Base) / 8 : (k == 1) ? (src - Base + tl / 2) / 8 : (src - Base + tl - 1) / 8;
    u_tcdm.mark_uncorrectable(w);
    rm.uncorrectable[w] = 1'b1;
    xs.push_back(mk(rand_port(), desc(ExtDst + 32'h0100_0000 + 32'h1000 * k + 1, src, tl)));
    xs.push_back(mk(rand_port(), desc(ExtDst + 32'h0110_0000 + 32'h1000 * k, TcdmSrc + 32'h100, 64)));
    run_batch(1'b0, $sformatf("uncorrectable word %0d", k));
    u_tcdm.clear_uncorrectable();
    rm.uncorrectable.delete();
  end
endtask
