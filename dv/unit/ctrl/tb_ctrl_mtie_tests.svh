// The least mtimecmp under the mie.MTIE mask, included by tb_ctrl. Expected values from the
// registers chapter (MTIMECMP) and the power chapter (the timer term of QACTIVE):
// mtimecmp_min_o is the least MTIMECMP of the present harts whose mie.MTIE (mtie_i) is 1, all
// ones when there is none; a change of mtie_i, like a MTIMECMP write, raises
// mtimecmp_settling_o from the next cycle until the output shows it; mtip of a hart does not
// depend on its MTIE. The bench's reference is the least value over the enabled harts of its
// own copy of the MTIMECMP registers.

logic [63:0] mtie_cmp[nj_cfg_pkg::MaxHarts];

function automatic logic [63:0] mtie_least();
  logic [63:0] least = '1;
  for (int k = 0; k < N; k++) begin
    if (mtie[k] && (mtie_cmp[k] < least)) least = mtie_cmp[k];
  end
  return least;
endfunction

task automatic mtie_write_cmp(int unsigned h, logic [63:0] v);
  hwr(RegMtimecmp + 12'(8 * h) + 12'h4, v[63:32]);
  hwr(RegMtimecmp + 12'(8 * h), v[31:0]);
  if (h < N) mtie_cmp[h] = v;
endtask

// A new MTIE mask (bit 0 flipped if it equals the current one) at a falling edge: the
// settling flag must be high after the next rising edge.
task automatic mtie_set(logic [N-1:0] mask);
  if (mask == mtie) mask[0] = !mask[0];
  @(negedge clk);
  mtie = mask;
  @(negedge clk);
  if (!mtimecmp_settling) fail($sformatf("settling flag low after the MTIE change to %b", mask));
endtask

task automatic mtie_expect(string what);
  automatic logic [63:0] least = mtie_least();
  automatic int unsigned n = 0;
  while ((mtimecmp_settling || (mtimecmp_min !== least)) && (n < 8)) begin
    @(negedge clk);
    n++;
  end
  if (mtimecmp_min !== least) begin
    fail($sformatf("%s: least mtimecmp %h, expected %h (MTIE %b)", what, mtimecmp_min, least, mtie
         ));
  end
  if (mtimecmp_settling) fail($sformatf("%s: mtimecmp settling flag stuck", what));
endtask

task automatic test_mtie_mask();
  automatic logic [63:0] past;
  for (int h = 0; h < nj_cfg_pkg::MaxHarts; h++) mtie_cmp[h] = '1;
  mtie_set('0);
  mtie_expect("no MTIE set");
  // A timer taken and its MTIE cleared: hart 0's MTIMECMP stays below mtime, mtip stays 1, and
  // the least value ignores it while MTIE is 0.
  mtime_in = mtime_in + 64'd100;
  past = mtime_in - 64'd50;
  mtie_write_cmp(0, past);
  mtie_expect("hart 0 due, no MTIE set");
  mtie_set('1);
  mtie_expect("hart 0 due, every MTIE set");
  mtie_set(~N'(1));
  mtie_expect("hart 0 due, its MTIE cleared");
  repeat (6) @(negedge clk);
  if (!hart_ctrl[0].mtip) fail("mtip of hart 0 low with MTIMECMP below mtime and MTIE 0");
  if (mtimecmp_min !== '1) fail("least mtimecmp shows hart 0's due timer with its MTIE 0");
  mtie_set('1);
  mtie_expect("hart 0's MTIE set again");
  // Random MTIMECMP values, MTIE masks, and both at once (a mask change while a write is in
  // flight, 0 to 7 cycles after its start).
  for (int r = 0; r < 6 * N; r++) begin
    automatic int unsigned op = $urandom_range(2);
    automatic int unsigned h = $urandom_range(nj_cfg_pkg::MaxHarts - 1);
    automatic logic [63:0] v = {$urandom(), $urandom()};
    automatic logic [N-1:0] mask = N'($urandom());
    automatic int unsigned wait_cycles = $urandom_range(7);
    if ((r % 5) == 4) v = mtie_cmp[$urandom_range(N-1)];
    if (op == 0) begin
      mtie_write_cmp(h, v);
    end else if (op == 1) begin
      mtie_set(mask);
    end else begin
      fork
        mtie_write_cmp(h, v);
        begin
          repeat (wait_cycles) @(negedge clk);
          mtie = mask;
        end
      join
    end
    mtie_expect($sformatf("step %0d (op %0d, hart %0d)", r, op, h));
  end
  for (int h = 0; h < N; h++) mtie_write_cmp(h, '1);
  mtie_set('1);
  mtie_expect("every MTIMECMP all ones again");
endtask
