// tb_common_props: the proof harnesses of dv/formal run in simulation.
//
// The harnesses nj_fifo_formal (Depth 3 and 4, FallThrough off and on) and
// nj_rr_arbiter_formal (NumReq 4) hold the proved properties as concurrent assertions when
// FORMAL is not defined. This test drives their free inputs with random values each cycle,
// as the proofs do, including asynchronous resets held over a rising edge, flushes (no pop
// in a flush cycle, the proofs' assumption) and random choices of the tracked element.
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

  initial clk = 1'b0;
  always #(HalfPeriod) clk = !clk;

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
