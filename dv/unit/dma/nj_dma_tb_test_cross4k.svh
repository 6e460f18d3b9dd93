// Test cross4k: AXI-side rows starting a few bytes to a few beats before a 4 KiB boundary
// and running across one or more boundaries (bursts split at 4 KiB and, at 128 bits, at the
// 256-beat limit, which a 4 KiB-aligned 4 KiB row reaches exactly), both directions.
task automatic test_cross4k();
  int unsigned max_len;
  xs.delete();
  max_len = TcdmBytes / 8;  // 16 KiB at edge_main, 4 KiB at sensor_node
  for (int unsigned r = 0; r < 24; r++) begin
    int unsigned len;
    logic [31:0] a;
    desc_t d;
    a = 32'h1000 * (r + 3) - $urandom_range(3 * B, 1);
    if (r % 6 == 5) a = 32'h1000 * (r + 3);  // 4 KiB aligned
    len = $urandom_range(max_len, 2);
    if (r % 6 == 5) len = 4096 + (r % 2) * B;
    if (len > max_len) len = max_len;
    if (r % 2 == 0) begin
      d = desc(TcdmDst + $urandom_range(B - 1), ExtSrc + a, len);
    end else begin
      d = desc(ExtDst + a, TcdmSrc + $urandom_range(TcdmBytes / 4), len);
    end
    xs.push_back(mk(rand_port(), d));
    if (xs.size() == 1 || r % 2 == 1) begin
      run_batch(1'b0, $sformatf("cross4k %0d", r));
      xs.delete();
    end
  end
endtask
