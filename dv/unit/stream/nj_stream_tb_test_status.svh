// Test status: register read-back (repeat bits [7:0] only, bound and stride of every
// implemented dimension, 0 for unimplemented dimensions and reserved indices, rptr/wptr
// return the base of the last launch), status polling during a job (BUSY while it runs,
// DONE after it, DONE cleared by the next launch), and the drained signal around write
// jobs (also checked every cycle by the bench's monitor).
task automatic test_status();
  logic [31:0] st;
  logic [31:0] v;
  logic [31:0] val;
  int id;
  job_cfg_t j;
  bit seen_busy;
  // Read-back of the configuration registers.
  scfg_write(RegRepeat, 32'hdead_be05);
  scfg_read(RegRepeat, v);
  if (v !== 32'h0000_0005) fail($sformatf("repeat reads %h", v));
  for (int d = 0; d < 4; d++) begin
    val = rng_test.urandom();
    scfg_write(RegBound + d, val);
    scfg_read(RegBound + d, v);
    if (v !== ((d < Dims) ? val : 32'h0)) fail($sformatf("bound[%0d] reads %h", d, v));
    val = rng_test.urandom();
    scfg_write(RegStride + d, val);
    scfg_read(RegStride + d, v);
    if (v !== ((d < Dims) ? val : 32'h0)) fail($sformatf("stride[%0d] reads %h", d, v));
  end
  // idx_cfg (10) keeps IDX_SIZE, SHIFT and INDIRECT; data_base (11) all bits (indirect
  // mode, stream chapter); both are cleared again so later launches stay affine.
  val = rng_test.urandom();
  scfg_write(10, val);
  scfg_read(10, v);
  if (v !== (val & 32'h173)) fail($sformatf("idx_cfg reads %h after %h", v, val));
  scfg_write(10, 32'h0);
  val = rng_test.urandom();
  scfg_write(11, val);
  scfg_read(11, v);
  if (v !== val) fail($sformatf("data_base reads %h after %h", v, val));
  for (int r = 12; r < 24; r++) begin
    scfg_write(r, rng_test.urandom());
    scfg_read(r, v);
    if (v !== '0) fail($sformatf("reserved index %0d reads %h", r, v));
  end
  if (Dims < 4) begin
    // a launch register of an unimplemented dimension launches nothing
    int g0;
    g0 = grant_log_cnt;
    scfg_write(RegRptr + Dims, TcdmBase + 32'h100);
    idle(20);
    scfg_read(RegStatus, st);
    if (grant_log_cnt != g0 || st[StBusy]) fail("launch of an unimplemented dimension ran");
  end
  // Status polling.
  u_mem.gnt_pct = 20;
  for (int w = 0; w < 2; w++) begin
    j = rand_job(1, w[0]);
    j.bound[0] = 40;
    j.stride[0] = 32'(ElemBytes);
    j.base = TcdmBase + 32'h600;
    launch(j, id);
    scfg_read(RegStatus, st);
    if (st[StDone]) fail("DONE not cleared by a launch");
    if (!st[StBusy]) fail("BUSY not set while a job runs");
    scfg_read(j.write ? RegWptr : RegRptr, v);
    if (v !== j.base) fail($sformatf("launch register reads %h, expected base %h", v, j.base));
    seen_busy = 1'b0;
    do begin
      scfg_read(RegStatus, st);
      if (st[StBusy]) seen_busy = 1'b1;
      if (st[StError]) fail("ERROR during a good job");
    end while (st[StBusy]);
    if (!model_empty()) fail("BUSY cleared before the job completed");
    if (!st[StDone]) fail("DONE not set when BUSY cleared");
    if (!seen_busy) fail("BUSY never seen");
  end
  // Drained around a write job with slow pushes and grants.
  u_mem.gnt_pct = 30;
  push_delay_max = 12;
  j = rand_job(2, 1'b1);
  launch(j, id);
  wait_done(st);
  idle(4);
  if (!drained) fail("drained_o low after every write was acknowledged");
  push_delay_max = 5;
endtask
