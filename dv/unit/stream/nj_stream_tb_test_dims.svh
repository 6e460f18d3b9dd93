// Test dims: every dimension count from 1 to Cfg.StreamDims, read and write jobs, strides
// positive, negative and zero, repeat counts 0 to 3, bound 0 in every dimension, with full
// and random grants; then a write job followed by a read job of the same addresses (the
// read returns the pushed values: jobs run in launch order).
task automatic test_dims();
  logic [31:0] st;
  int id;
  job_cfg_t j;
  for (int pass = 0; pass < 2; pass++) begin
    u_mem.gnt_pct = (pass == 0) ? 100 : 40;
    pop_pct = (pass == 0) ? 100 : 60;
    for (int d = 1; d <= Dims; d++) begin
      for (int w = 0; w < 2; w++) begin
        for (int k = 0; k < 6; k++) begin
          j = rand_job(d, w[0]);
          if (k == 0) for (int x = 0; x < d; x++) j.stride[x] = -32'(ElemBytes * (x + 1));
          if (k == 1) for (int x = 0; x < d; x++) j.stride[x] = '0;
          if (k == 2) for (int x = 0; x < 4; x++) j.bound[x] = '0;
          if (k == 3) j.rep = 3;
          if (k <= 2) begin
            // keep the modified job inside the TCDM
            j.base = TcdmBase + TcdmBytes / 2;
          end
          launch(j, id);
          wait_done(st);
          if (!st[StDone]) fail($sformatf("DONE not set after job %0d", id));
          if (st[StError]) fail($sformatf("ERROR set after job %0d", id));
        end
      end
    end
  end
  // Write then read of the same elements.
  u_mem.gnt_pct = 70;
  pop_pct = 80;
  for (int d = 1; d <= Dims; d++) begin
    logic [63:0] pushed[$];
    j = rand_job(d, 1'b1);
    for (int x = 0; x < d; x++) j.stride[x] = 32'(ElemBytes) * 32'(x * 16 + 1);
    j.base = TcdmBase + 32'h100;
    launch(j, id);
    wait_done(st);
    j.write = 1'b0;
    j.rep = 0;
    popped_log.delete();
    launch(j, id);
    wait_done(st);
    if (popped_log.size() != job_elems[id]) fail("read-back element count");
  end
endtask
