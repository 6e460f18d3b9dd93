// tb_common_fifo: random test of one nj_fifo configuration against a queue model.
//
// Expected behaviour from the cell's header: push ready while not full, pop valid while
// not empty (or, with FallThrough, while a push is offered to an empty FIFO, which is then
// visible at once), count_o the registered fill level, flush empties in one cycle and wins
// over a push in the same cycle. Inputs change at the falling edge and are checked just
// after; the model moves on the transfers of the following rising edge. The source keeps
// valid and data until accepted. Phases: balanced random traffic, fill-biased,
// drain-biased, random flushes, and asynchronous resets at random points of the cycle,
// each held over one to three rising edges.
`timescale 1ns / 1ps

module tb_common_fifo #(
    parameter int unsigned Depth = 4,
    parameter bit FallThrough = 1'b0,
    parameter int unsigned Id = 0,
    parameter realtime HalfPeriod = 1.0ns
) (
    output logic done_o
);
  import tb_common_pkg::*;

  typedef logic [15:0] data_t;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic                  clk;
  logic                  rst_n;
  logic                  flush;
  logic                  push_valid;
  logic                  push_ready;
  data_t                 push_data;
  logic                  pop_valid;
  logic                  pop_ready;
  data_t                 pop_data;
  logic [CountWidth-1:0] count;

  initial clk = 1'b0;
  always #(HalfPeriod) clk = !clk;

  nj_fifo #(
      .data_t     (data_t),
      .Depth      (Depth),
      .FallThrough(FallThrough)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (flush),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  data_t       model[$];
  logic        push_pending;
  int unsigned num_push;
  int unsigned num_pop;
  int unsigned num_flush;
  int unsigned num_reset;
  int unsigned num_full;
  int unsigned num_through;
  string       name;

  // One cycle: drive at the falling edge, check, and apply the transfers to the model.
  task automatic step(int unsigned push_pct, int unsigned pop_pct, int unsigned flush_pct);
    logic push_fire;
    logic pop_fire;
    logic through;
    @(negedge clk);
    if (!push_pending) begin
      push_valid = tb_chance(push_pct);
      push_data  = data_t'($urandom);
    end
    flush = tb_chance(flush_pct);
    // A pop in a flush cycle is not specified by the header: none is offered.
    pop_ready = flush ? 1'b0 : tb_chance(pop_pct);
    #(HalfPeriod / 8);
    if (count !== CountWidth'(model.size())) begin
      tb_fail($sformatf("%s: count_o %0d, model level %0d", name, count, model.size()));
    end
    if (push_ready !== (model.size() < Depth)) begin
      tb_fail($sformatf("%s: push_ready_o %b at level %0d", name, push_ready, model.size()));
    end
    through = FallThrough && (model.size() == 0) && push_valid;
    if (!flush) begin
      if (pop_valid !== ((model.size() != 0) || through)) begin
        tb_fail($sformatf(
                "%s: pop_valid_o %b at level %0d, push_valid_i %b",
                name,
                pop_valid,
                model.size(),
                push_valid
                ));
      end
      if (pop_valid && (model.size() != 0) && (pop_data !== model[0])) begin
        tb_fail($sformatf("%s: pop_data_o %h, expected %h", name, pop_data, model[0]));
      end
      if (pop_valid && through && (pop_data !== push_data)) begin
        tb_fail($sformatf("%s: fall-through pop_data_o %h, expected %h", name, pop_data, push_data
                ));
      end
    end
    push_fire = push_valid && push_ready;
    pop_fire  = pop_valid && pop_ready;
    if (push_valid && !push_ready) num_full++;
    if (flush) begin
      model.delete();
      num_flush++;
      push_pending = 1'b0;
    end else begin
      if (pop_fire && model.size() != 0) begin
        void'(model.pop_front());
        num_pop++;
      end
      if (push_fire) begin
        num_push++;
        if (pop_fire && through) begin
          num_pop++;
          num_through++;
        end else begin
          model.push_back(push_data);
        end
      end
      push_pending = push_valid && !push_ready;
    end
  endtask

  // Asynchronous reset at a random point after a rising edge, held for 1 to 3 cycles.
  task automatic reset_under_traffic();
    @(posedge clk);
    #(HalfPeriod * ($urandom_range(10, 90) / 100.0));
    rst_n = 1'b0;
    push_valid = 1'b0;
    push_pending = 1'b0;
    flush = 1'b0;
    model.delete();
    num_reset++;
    #(HalfPeriod / 16);
    if (count !== '0 || pop_valid !== 1'b0) begin
      tb_fail($sformatf(
              "%s: reset did not empty at once (count %0d, pop_valid %b)", name, count, pop_valid));
    end
    // Held over a rising edge: Verilator evaluates disable iff of the bound checkers only
    // at the clock, so a shorter pulse would leave their attempts running.
    @(posedge clk);
    repeat ($urandom_range(1, 3)) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin : proc_test
    int unsigned cycles;
    process::self().srandom(tb_seed(Id));
    name = $sformatf("nj_fifo Depth=%0d FallThrough=%0d", Depth, FallThrough);
    cycles = tb_cycles(2000);
    done_o = 1'b0;
    rst_n = 1'b0;
    flush = 1'b0;
    push_valid = 1'b0;
    push_data = '0;
    pop_ready = 1'b0;
    push_pending = 1'b0;
    {num_push, num_pop, num_flush, num_reset, num_full, num_through} = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (cycles) step(50, 50, 0);
    repeat (cycles / 2) step(90, 20, 0);
    repeat (cycles / 2) step(20, 90, 0);
    repeat (cycles / 2) step(100, 100, 0);
    repeat (cycles) step(60, 60, 3);
    for (int r = 0; r < 8; r++) begin
      repeat ($urandom_range(5, 40)) step(70, 50, 0);
      reset_under_traffic();
    end
    repeat (cycles / 2) step(60, 60, 1);
    // Drain and check that nothing is left over.
    while (model.size() != 0) step(0, 100, 0);
    step(0, 100, 0);
    if (num_full == 0 || num_push < Depth) begin
      tb_fail($sformatf("%s: the FIFO was never full", name));
    end
    if (FallThrough && num_through == 0) begin
      tb_fail($sformatf("%s: no fall-through transfer seen", name));
    end
    $display("%s: %0d pushes, %0d pops, %0d flushes, %0d resets, %0d fall-through", name, num_push,
             num_pop, num_flush, num_reset, num_through);
    done_o = 1'b1;
  end

endmodule
