// tb_common_props: the proof harnesses of dv/formal run in simulation.
//
// The harnesses nj_fifo_formal (Depth 3 and 4, FallThrough off and on), nj_rr_arbiter_formal
// (NumReq 4), nj_cdc_handshake_formal (41-bit payload, both clock orders) and
// nj_cdc_sync_formal (the three proofs' parameters) hold the proved properties as concurrent
// assertions when FORMAL is not defined. This test drives their free inputs with random
// values each cycle, as the proofs do, including asynchronous resets held over a rising
// edge, flushes (no pop in a flush cycle, the proofs' assumption) and random choices of the
// tracked element. The CDC harnesses' second clock (clk_b) runs at 1.3 times the period;
// the MinHold input changes at most every fourth clk cycle (the proof's assumption).
`timescale 1ns / 1ps

module tb_common_props #(
    parameter int unsigned Id = 0,
    parameter realtime HalfPeriod = 1.0ns
) (
    output logic done_o
);
  import tb_common_pkg::*;

  localparam int unsigned NumFifos = 4;

  logic                      clk;
  logic                      rst_n;
  logic [NumFifos-1:0]       flush;
  logic [NumFifos-1:0]       push_valid;
  logic [NumFifos-1:0][ 7:0] push_data;
  logic [NumFifos-1:0]       pop_ready;
  logic [NumFifos-1:0]       track;
  logic [         3:0]       req;
  logic                      advance;
  logic                      clk_b;
  logic [         1:0]       hs_src_valid;
  logic [         1:0][40:0] hs_src_data;
  logic [         1:0]       hs_dst_ready;
  logic [         8:0]       sync_d9;
  logic [         2:0]       sync_d3;
  logic                      sync_d1;
  int unsigned               sync_hold;

  initial clk = 1'b0;
  always #(HalfPeriod) clk = !clk;
  initial begin
    clk_b = 1'b0;
    #(HalfPeriod * 0.37);
    forever #(HalfPeriod * 1.3) clk_b = !clk_b;
  end

  for (genvar f = 0; f < NumFifos; f++) begin : gen_fifo
    nj_fifo_formal #(
        .Depth      (3 + f / 2),
        .FallThrough(f % 2)
    ) u_harness (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .flush_i     (flush[f]),
        .push_valid_i(push_valid[f]),
        .push_data_i (push_data[f]),
        .pop_ready_i (pop_ready[f]),
        .track_i     (track[f])
    );
  end

  nj_rr_arbiter_formal #(
      .NumReq(4)
  ) u_arb_harness (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (req),
      .advance_i(advance)
  );

  // Handshake crossings: clk to clk_b and clk_b to clk.
  nj_cdc_handshake_formal #(
      .DataWidth(41)
  ) u_hs_harness_fwd (
      .src_clk_i  (clk),
      .dst_clk_i  (clk_b),
      .rst_ni     (rst_n),
      .src_valid_i(hs_src_valid[0]),
      .src_data_i (hs_src_data[0]),
      .dst_ready_i(hs_dst_ready[0])
  );

  nj_cdc_handshake_formal #(
      .DataWidth(41)
  ) u_hs_harness_rev (
      .src_clk_i  (clk_b),
      .dst_clk_i  (clk),
      .rst_ni     (rst_n),
      .src_valid_i(hs_src_valid[1]),
      .src_data_i (hs_src_data[1]),
      .dst_ready_i(hs_dst_ready[1])
  );

  // Level synchronizers into clk_b, inputs changing on clk.
  nj_cdc_sync_formal #(
      .Width(9)
  ) u_sync_harness_w9 (
      .src_clk_i({9{clk}}),
      .clk_i    (clk_b),
      .rst_ni   (rst_n),
      .d_i      (sync_d9)
  );

  nj_cdc_sync_formal #(
      .Width     (3),
      .ResetValue(3'b101)
  ) u_sync_harness_w3 (
      .src_clk_i({3{clk}}),
      .clk_i    (clk_b),
      .rst_ni   (rst_n),
      .d_i      (sync_d3)
  );

  nj_cdc_sync_formal #(
      .Width  (1),
      .MinHold(2)
  ) u_sync_harness_w1 (
      .src_clk_i(clk),
      .clk_i    (clk_b),
      .rst_ni   (rst_n),
      .d_i      (sync_d1)
  );

  always @(negedge clk) begin : proc_cdc_src
    hs_src_valid[0] = tb_chance(50);
    hs_src_data[0]  = {$urandom, $urandom};
    sync_d9         = 9'($urandom);
    sync_d3         = 3'($urandom);
    sync_hold       = sync_hold + 1;
    if ((sync_hold >= 4) && tb_chance(50)) begin
      sync_d1   = !sync_d1;
      sync_hold = 0;
    end
    hs_dst_ready[1] = tb_chance(60);
  end

  always @(negedge clk_b) begin : proc_cdc_b
    hs_src_valid[1] = tb_chance(50);
    hs_src_data[1]  = {$urandom, $urandom};
    hs_dst_ready[0] = tb_chance(60);
  end

  task automatic step(int unsigned push_pct, int unsigned pop_pct, int unsigned flush_pct);
    @(negedge clk);
    for (int f = 0; f < NumFifos; f++) begin
      push_valid[f] = tb_chance(push_pct);
      push_data[f]  = 8'($urandom);
      flush[f]      = tb_chance(flush_pct);
      pop_ready[f]  = flush[f] ? 1'b0 : tb_chance(pop_pct);
      track[f]      = tb_chance(20);
    end
    req = 4'($urandom);
    if (tb_chance(20)) req = 4'hf;
    advance = tb_chance(60);
  endtask

  initial begin : proc_test
    int unsigned cycles;
    process::self().srandom(tb_seed(Id));
    cycles = tb_cycles(2000);
    done_o = 1'b0;
    rst_n = 1'b0;
    {flush, push_valid, push_data, pop_ready, track, req, advance} = '0;
    {hs_src_valid, hs_src_data, hs_dst_ready, sync_d9, sync_d3, sync_d1} = '0;
    sync_hold = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int r = 0; r < 8; r++) begin
      repeat (cycles / 8) step(60, 50, 2);
      repeat (cycles / 16) step(90, 30, 0);
      repeat (cycles / 16) step(30, 90, 0);
      @(posedge clk);
      #(HalfPeriod / 3);
      rst_n = 1'b0;
      @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;
    end
    done_o = 1'b1;
  end

endmodule
