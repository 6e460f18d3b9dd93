// tb_common_cdc_fifo: ordered, lossless transfer through nj_cdc_fifo between two clocks.
//
// The two clocks are unrelated (periods and phase offset chosen so that their edges never
// coincide). Each side drives at the falling edge of its own clock and checks just after;
// one queue model is shared by the two sides: the source appends every accepted element,
// the destination compares every presented element with the oldest one and removes it when
// taken. From the header: dst_valid_o rises two to three destination cycles after a push
// into an empty FIFO; with the destination stalled the source accepts exactly Depth
// elements. Phases: latency probe, full-FIFO probe, random valid and ready on both sides,
// and resets of both domains under traffic (both asserted together, released apart).
`timescale 1ns / 1ps

module tb_common_cdc_fifo #(
    parameter int unsigned Depth = 8,
    parameter int unsigned Id = 0,
    parameter realtime SrcHalfPeriod = 1.0ns,
    parameter realtime DstHalfPeriod = 1.25ns,
    parameter realtime DstOffset = 0.37ns
) (
    output logic done_o
);
  import tb_common_pkg::*;

  typedef logic [23:0] data_t;

  logic  src_clk;
  logic  src_rst_n;
  logic  src_valid;
  logic  src_ready;
  data_t src_data;
  logic  dst_clk;
  logic  dst_rst_n;
  logic  dst_valid;
  logic  dst_ready;
  data_t dst_data;

  initial begin
    src_clk = 1'b0;
    forever #(SrcHalfPeriod) src_clk = !src_clk;
  end
  initial begin
    dst_clk = 1'b0;
    #(DstOffset);
    forever #(DstHalfPeriod) dst_clk = !dst_clk;
  end

  nj_cdc_fifo #(
      .data_t(data_t),
      .Depth (Depth)
  ) u_dut (
      .src_clk_i  (src_clk),
      .src_rst_ni (src_rst_n),
      .src_valid_i(src_valid),
      .src_ready_o(src_ready),
      .src_data_i (src_data),
      .dst_clk_i  (dst_clk),
      .dst_rst_ni (dst_rst_n),
      .dst_valid_o(dst_valid),
      .dst_ready_i(dst_ready),
      .dst_data_o (dst_data)
  );

  data_t       model[$];
  int unsigned src_pct;
  int unsigned dst_pct;
  logic        src_run;
  logic        dst_run;
  logic        src_pending;
  data_t       next_value;
  int unsigned num_push;
  int unsigned num_pop;
  int unsigned dst_edges;
  int unsigned push_edge_mark;
  string       name;

  always @(posedge dst_clk) dst_edges++;

  // Source side: random valid while src_run, payload a running count.
  initial begin : proc_src
    process::self().srandom(tb_seed(Id));
    forever begin
      @(negedge src_clk);
      if (!src_run) begin
        src_valid = 1'b0;
        src_pending = 1'b0;
        continue;
      end
      if (!src_pending) begin
        src_valid = tb_chance(src_pct);
        src_data  = next_value;
      end
      #(SrcHalfPeriod / 8);
      if (src_valid && src_ready && src_rst_n && src_run) begin
        model.push_back(src_data);
        next_value++;
        num_push++;
        src_pending = 1'b0;
        @(posedge src_clk);
        push_edge_mark = dst_edges;
      end else begin
        src_pending = src_valid && src_rst_n && src_run;
      end
    end
  end

  // Destination side: random ready while dst_run, every presented element checked.
  initial begin : proc_dst
    process::self().srandom(tb_seed(Id + 1));
    forever begin
      @(negedge dst_clk);
      if (!dst_run) begin
        dst_ready = 1'b0;
        continue;
      end
      dst_ready = tb_chance(dst_pct);
      #(DstHalfPeriod / 8);
      if (dst_valid && dst_rst_n && dst_run) begin
        if (model.size() == 0) begin
          tb_fail($sformatf("%s: dst_valid_o with nothing pushed", name));
        end
        if (dst_data !== model[0]) begin
          tb_fail($sformatf("%s: dst_data_o %h, expected %h", name, dst_data, model[0]));
        end
        if (dst_ready) begin
          void'(model.pop_front());
          num_pop++;
        end
      end
    end
  end

  task automatic reset_both();
    #(SrcHalfPeriod * ($urandom_range(5, 95) / 50.0));
    src_rst_n = 1'b0;
    dst_rst_n = 1'b0;
    src_run = 1'b0;
    dst_run = 1'b0;
    model.delete();
    #(SrcHalfPeriod / 16);
    if (dst_valid !== 1'b0) tb_fail({name, ": dst_valid_o high during reset"});
    repeat (3) @(negedge src_clk);
    repeat (3) @(negedge dst_clk);
    #(SrcHalfPeriod * ($urandom_range(0, 100) / 50.0));
    src_rst_n = 1'b1;
    #(DstHalfPeriod * ($urandom_range(0, 100) / 50.0));
    dst_rst_n = 1'b1;
    repeat (2) @(negedge src_clk);
    repeat (2) @(negedge dst_clk);
  endtask

  initial begin : proc_test
    int unsigned cycles;
    int unsigned latency;
    int unsigned worst_latency;
    int unsigned accepted;
    realtime     t_start;
    realtime     t_end;
    name = $sformatf("nj_cdc_fifo %0.2f/%0.2f ns", 2 * SrcHalfPeriod, 2 * DstHalfPeriod);
    cycles = tb_cycles(2000);
    done_o = 1'b0;
    src_rst_n = 1'b0;
    dst_rst_n = 1'b0;
    src_valid = 1'b0;
    src_data = '0;
    dst_ready = 1'b0;
    src_run = 1'b0;
    dst_run = 1'b0;
    src_pending = 1'b0;
    next_value = 24'h10_0000;
    num_push = 0;
    num_pop = 0;
    worst_latency = 0;
    #(SrcHalfPeriod * 7);
    src_rst_n = 1'b1;
    #(DstHalfPeriod * 3);
    dst_rst_n = 1'b1;
    repeat (3) @(negedge src_clk);
    repeat (3) @(negedge dst_clk);
    // Latency probe: single elements into an empty FIFO.
    dst_pct = 100;
    dst_run = 1'b1;
    for (int k = 0; k < 8; k++) begin
      src_pct = 100;
      src_run = 1'b1;
      wait (num_push == k + 1);
      src_run = 1'b0;
      @(posedge src_clk);
      #(SrcHalfPeriod / 4);
      wait (dst_valid === 1'b1);
      latency = dst_edges - push_edge_mark;
      if (latency < 2 || latency > 3) begin
        tb_fail($sformatf("%s: dst_valid_o %0d destination edges after the push", name, latency));
      end
      if (latency > worst_latency) worst_latency = latency;
      wait (num_pop == k + 1);
      // The pop takes place at the next destination edge; the FIFO is then empty.
      @(posedge dst_clk);
      #(DstHalfPeriod / 8);
      if (dst_valid) tb_fail($sformatf("%s: dst_valid_o high with the FIFO empty", name));
      repeat ($urandom_range(1, 4)) @(negedge src_clk);
    end
    $display("PERF cdc_fifo_%0.0fps_to_%0.0fps_latency = %0d cycles", 2000 * SrcHalfPeriod,
             2000 * DstHalfPeriod, worst_latency);
    // Full probe: destination stalled, the source offers continuously.
    dst_run = 1'b0;
    accepted = num_push;
    src_pct = 100;
    src_run = 1'b1;
    repeat (Depth * 4 + 40) @(negedge src_clk);
    repeat (10) @(negedge dst_clk);
    src_run = 1'b0;
    if (num_push - accepted != Depth) begin
      tb_fail($sformatf(
              "%s: %0d elements accepted while stalled, Depth %0d", name, num_push - accepted, Depth
              ));
    end
    dst_pct = 100;
    dst_run = 1'b1;
    wait (model.size() == 0);
    // Throughput with both sides always ready.
    accepted = num_pop;
    src_pct = 100;
    src_run = 1'b1;
    t_start = $realtime;
    repeat (400) @(negedge dst_clk);
    t_end = $realtime;
    $display("%s: %0d transfers in %0d destination cycles, %0d source cycles", name,
             num_pop - accepted, 400, int'((t_end - t_start) / (2 * SrcHalfPeriod)));
    // Random valid and ready.
    src_pct = 60;
    dst_pct = 60;
    repeat (cycles) @(negedge src_clk);
    src_pct = 90;
    dst_pct = 30;
    repeat (cycles) @(negedge src_clk);
    src_pct = 30;
    dst_pct = 90;
    repeat (cycles) @(negedge src_clk);
    // Resets under traffic.
    for (int r = 0; r < 4; r++) begin
      src_pct = 80;
      dst_pct = 50;
      src_run = 1'b1;
      dst_run = 1'b1;
      repeat ($urandom_range(10, 60)) @(negedge src_clk);
      reset_both();
    end
    src_pct = 70;
    dst_pct = 70;
    src_run = 1'b1;
    dst_run = 1'b1;
    repeat (cycles / 2) @(negedge src_clk);
    src_run = 1'b0;
    dst_pct = 100;
    repeat (Depth * 4 + 20) @(negedge dst_clk);
    if (model.size() != 0 || dst_valid) begin
      tb_fail($sformatf("%s: %0d elements not delivered", name, model.size()));
    end
    $display("%s: %0d pushed, %0d popped", name, num_push, num_pop);
    done_o = 1'b1;
  end

endmodule
