// tb_common_arb: test of nj_rr_arbiter against a round-robin reference model.
//
// From the header: the lowest-numbered request at or above the priority pointer wins,
// wrapping; the pointer moves past the winner only when advance_i is high. The model's
// pointer starts at requester 0 after reset. Checked every cycle: the exact grant, one-hot,
// gnt_idx_o, gnt_valid_o, a grant held (same requests, no advance) keeps its requester,
// and a requester that keeps requesting is granted within NumReq taken grants.
`timescale 1ns / 1ps

module tb_common_arb #(
    parameter int unsigned NumReq = 4,
    parameter int unsigned Id = 0,
    parameter realtime HalfPeriod = 1.0ns
) (
    output logic done_o
);
  import tb_common_pkg::*;

  localparam int unsigned IdxWidth = (NumReq > 1) ? $clog2(NumReq) : 1;

  logic                clk;
  logic                rst_n;
  logic [  NumReq-1:0] req;
  logic                advance;
  logic [  NumReq-1:0] gnt;
  logic [IdxWidth-1:0] gnt_idx;
  logic                gnt_valid;

  initial clk = 1'b0;
  always #(HalfPeriod) clk = !clk;

  nj_rr_arbiter #(
      .NumReq(NumReq)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_i      (req),
      .advance_i  (advance),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

  int unsigned ptr;
  int unsigned passed[NumReq];
  int unsigned worst_wait;
  int unsigned num_grants;
  logic [NumReq-1:0] prev_req;
  logic [NumReq-1:0] prev_gnt;
  logic prev_advance;
  string name;

  function automatic int model_winner(logic [NumReq-1:0] r);
    for (int unsigned k = 0; k < NumReq; k++) begin
      int unsigned i = (ptr + k) % NumReq;
      if (r[i]) return int'(i);
    end
    return -1;
  endfunction

  task automatic step(int unsigned req_pct, int unsigned adv_pct, logic [NumReq-1:0] hold);
    int w;
    @(negedge clk);
    for (int unsigned i = 0; i < NumReq; i++) begin
      req[i] = hold[i] ? 1'b1 : tb_chance(req_pct);
    end
    advance = tb_chance(adv_pct);
    #(HalfPeriod / 8);
    w = model_winner(req);
    if (w < 0) begin
      if (gnt !== '0 || gnt_valid !== 1'b0) begin
        tb_fail($sformatf("%s: grant %b without requests", name, gnt));
      end
    end else begin
      if (gnt !== (NumReq'(1) << w)) begin
        tb_fail($sformatf("%s: req %b pointer %0d: grant %b, expected %0d", name, req, ptr, gnt, w
                ));
      end
      if (gnt_idx !== IdxWidth'(w) || gnt_valid !== 1'b1) begin
        tb_fail($sformatf(
                "%s: gnt_idx_o %0d gnt_valid_o %b, expected %0d", name, gnt_idx, gnt_valid, w));
      end
    end
    if (!$onehot0(gnt)) tb_fail($sformatf("%s: grant %b not one-hot", name, gnt));
    if (!prev_advance && req == prev_req && prev_gnt != '0 && gnt != prev_gnt) begin
      tb_fail($sformatf("%s: grant moved from %b to %b without advance", name, prev_gnt, gnt));
    end
    // Fairness: taken grants that pass over a waiting requester.
    for (int unsigned i = 0; i < NumReq; i++) begin
      if (!req[i] || (gnt[i] && advance)) begin
        if (req[i] && passed[i] > worst_wait) worst_wait = passed[i];
        passed[i] = 0;
      end else if (advance && gnt_valid) begin
        passed[i]++;
        if (passed[i] >= NumReq) begin
          tb_fail($sformatf("%s: requester %0d passed over %0d times", name, i, passed[i]));
        end
      end
    end
    if (advance && w >= 0) begin
      ptr = (int'(w) + 1) % NumReq;
      num_grants++;
    end
    prev_req = req;
    prev_gnt = gnt;
    prev_advance = advance;
  endtask

  initial begin : proc_test
    int unsigned cycles;
    process::self().srandom(tb_seed(Id));
    name = $sformatf("nj_rr_arbiter NumReq=%0d", NumReq);
    cycles = tb_cycles(2000);
    done_o = 1'b0;
    rst_n = 1'b0;
    req = '0;
    advance = 1'b0;
    ptr = 0;
    worst_wait = 0;
    num_grants = 0;
    prev_req = '0;
    prev_gnt = '0;
    prev_advance = 1'b1;
    foreach (passed[i]) passed[i] = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // Every requester, always advancing: strict rotation.
    repeat (4 * NumReq) step(100, 100, '0);
    // Priority kept while advance_i is low.
    repeat (50) step(100, 20, '0);
    repeat (cycles) step(50, 70, '0);
    // A persistent requester against random competition, for each requester.
    for (int unsigned i = 0; i < NumReq; i++) begin
      repeat (cycles / NumReq) step(80, 60, NumReq'(1) << i);
    end
    repeat (cycles) step(30, 50, '0);
    // Reset puts the pointer back to requester 0.
    @(negedge clk);
    rst_n = 1'b0;
    req = '0;
    advance = 1'b0;
    ptr = 0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (cycles / 2) step(60, 60, '0);
    $display("%s: %0d grants taken, worst wait %0d grants", name, num_grants, worst_wait);
    done_o = 1'b1;
  end

endmodule
