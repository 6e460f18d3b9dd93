// Test align: every source offset and every destination offset modulo the bus width B,
// with every length residue modulo B for each of them (len = ((5a + 3d) mod B) + kB, 5 and 3
// odd), in both directions, from random ports, 64 transfers per concurrent batch.
task automatic test_align();
  logic [31:0] tdst;
  logic [31:0] edst;
  xs.delete();
  tdst = TcdmDst;
  edst = ExtDst;
  for (int unsigned so = 0; so < B; so++) begin
    for (int unsigned dof = 0; dof < B; dof++) begin
      int unsigned len;
      desc_t d;
      len = (so * 5 + dof * 3) % B;
      if (len == 0) len = B;
      len += B * ((so + dof) % 3);
      if ((so + dof) % 2 == 0) begin
        d = desc(tdst + dof, ExtSrc + B * $urandom_range(4096) + so, len);
        tdst += ((len + dof + B - 1) / B + 1) * B;
      end else begin
        d = desc(edst + dof, TcdmSrc + B * $urandom_range(TcdmBytes / 2 / B - 8) + so, len);
        edst += ((len + dof + B - 1) / B + 1) * B;
      end
      xs.push_back(mk(rand_port(), d));
      if (xs.size() == 64) begin
        run_batch(1'b1, $sformatf("align src %0d", so));
        xs.delete();
        tdst = TcdmDst;
        edst = ExtDst;
      end
    end
  end
  if (xs.size() > 0) run_batch(1'b1, "align");
endtask
