// tb_common_cdc_fifo: ordered, lossless transfer through nj_cdc_fifo between two clocks.
//
// The two clocks are unrelated (periods and phase offset chosen so that their edges never
// coincide). Each side drives at the falling edge of its own clock and checks just after;
// one queue model is shared by the two sides: the source appends every accepted element,
// the destination compares every presented element with the oldest one and removes it when
// taken. From the header: dst_valid_o rises two to three destination cycles after a push
// into an empty FIFO, three to four with PortFlags; a freed entry shows at src_ready_o
// likewise (two to three source cycles after the pop, three to four with PortFlags); with
// the destination stalled the source accepts exactly Depth elements. From the bridges'
// headers (CheckRate, bridge depths): one transfer per cycle of the slower clock with both
// sides always ready. Phases: latency probe, full-FIFO probe with single pops (ready
// return), throughput, random valid and ready on both sides, and resets of both domains
// under traffic (both asserted together, released apart). PERF lines in cycles.
`timescale 1ns / 1ps

module tb_common_cdc_fifo #(
    parameter int unsigned Depth = 8,
    parameter bit PortFlags = 1'b0,
    parameter bit DstHeadReg = 1'b0,
    parameter bit CheckRate = 1'b1,
    parameter int unsigned Id = 0,
    parameter realtime SrcHalfPeriod = 1.0ns,
    parameter realtime DstHalfPeriod = 1.25ns,
    parameter realtime DstOffset = 0.37ns
) (
    output logic done_o
);
  import tb_common_pkg::*;

  typedef logic [23:0] data_t;

  // Crossing latency from the header, in edges of the receiving clock.
  localparam int unsigned CrossMin = PortFlags ? 3 : 2;
  localparam int unsigned CrossMax = CrossMin + 1;
  // Throughput window, in cycles of the slower clock.
  localparam int unsigned RateWindow = 200;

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
      .data_t    (data_t),
      .Depth     (Depth),
      .PortFlags (PortFlags),
      .DstHeadReg(DstHeadReg)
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
  int unsigned dst_credit;
  logic        src_pending;
  data_t       next_value;
  int unsigned num_push;
  int unsigned num_pop;
  int unsigned src_edges;
  int unsigned dst_edges;
  int unsigned push_edge_mark;
  int unsigned pop_edge_mark;
  string       name;
  string       tag;

  always @(posedge src_clk) src_edges++;
  always @(posedge dst_clk) dst_edges++;

  // Source side: random valid while src_run, payload a running count. A push counts at
  // its clock edge, where the destination edge count is marked.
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
        src_pending = 1'b0;
        @(posedge src_clk);
        push_edge_mark = dst_edges;
        num_push++;
      end else begin
        src_pending = src_valid && src_rst_n && src_run;
      end
    end
  end

  // Destination side: random ready while dst_run, otherwise ready for dst_credit pops;
  // every presented element checked. A pop counts at its clock edge, where the source
  // edge count is marked.
  initial begin : proc_dst
    process::self().srandom(tb_seed(Id + 1));
    forever begin
      @(negedge dst_clk);
      if (!dst_run && (dst_credit == 0)) begin
        dst_ready = 1'b0;
        continue;
      end
      dst_ready = dst_run ? tb_chance(dst_pct) : 1'b1;
      #(DstHalfPeriod / 8);
      if (dst_valid && dst_rst_n && (dst_run || (dst_credit != 0))) begin
        if (model.size() == 0) begin
          tb_fail($sformatf("%s: dst_valid_o with nothing pushed", name));
        end
        if (dst_data !== model[0]) begin
          tb_fail($sformatf("%s: dst_data_o %h, expected %h", name, dst_data, model[0]));
        end
        if (dst_ready) begin
          void'(model.pop_front());
          if (!dst_run) dst_credit--;
          @(posedge dst_clk);
          pop_edge_mark = src_edges;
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
    dst_credit = 0;
    model.delete();
    #(SrcHalfPeriod / 16);
    if (dst_valid !== 1'b0) tb_fail({name, ": dst_valid_o high during reset"});
    repeat (3) @(negedge src_clk);
    repeat (3) @(negedge dst_clk);
    if (dst_valid !== 1'b0) tb_fail({name, ": dst_valid_o high during reset"});
    #(SrcHalfPeriod * ($urandom_range(0, 100) / 50.0));
    src_rst_n = 1'b1;
    #(DstHalfPeriod * ($urandom_range(0, 100) / 50.0));
    dst_rst_n = 1'b1;
    repeat (2) @(negedge src_clk);
    repeat (2) @(negedge dst_clk);
    if (src_ready !== 1'b1) tb_fail({name, ": src_ready_o low after reset, FIFO empty"});
    if (dst_valid !== 1'b0) tb_fail({name, ": dst_valid_o high after reset, FIFO empty"});
  endtask

  // Destination edges from a push into the empty FIFO to dst_valid_o, k single elements.
  task automatic probe_latency(int unsigned k, output int unsigned lat_min,
                               output int unsigned lat_max);
    int unsigned latency;
    lat_min = '1;
    lat_max = 0;
    dst_pct = 100;
    dst_run = 1'b1;
    for (int i = 0; i < k; i++) begin
      int unsigned pushed = num_push;
      int unsigned popped = num_pop;
      src_pct = 100;
      src_run = 1'b1;
      wait (num_push == pushed + 1);
      src_run = 1'b0;
      if (dst_valid) tb_fail($sformatf("%s: dst_valid_o high at the push edge", name));
      wait (dst_valid === 1'b1);
      latency = dst_edges - push_edge_mark;
      if (latency < CrossMin || latency > CrossMax) begin
        tb_fail($sformatf(
                "%s: dst_valid_o %0d destination edges after the push, not %0d..%0d",
                name,
                latency,
                CrossMin,
                CrossMax
                ));
      end
      if (latency < lat_min) lat_min = latency;
      if (latency > lat_max) lat_max = latency;
      wait (num_pop == popped + 1);
      // The pop has taken place at this destination edge; the FIFO is empty.
      #(DstHalfPeriod / 8);
      if (dst_valid) tb_fail($sformatf("%s: dst_valid_o high with the FIFO empty", name));
      repeat ($urandom_range(1, 4)) @(negedge src_clk);
    end
  endtask

  // Full FIFO: destination stalled, the source offering continuously, then k single pops;
  // source edges from each pop to src_ready_o, and the FIFO full again after each refill.
  task automatic probe_full(int unsigned k, output int unsigned ret_min,
                            output int unsigned ret_max);
    int unsigned accepted;
    int unsigned ret;
    ret_min = '1;
    ret_max = 0;
    dst_run = 1'b0;
    accepted = num_push;
    src_pct = 100;
    src_run = 1'b1;
    repeat (Depth * 4 + 40) @(negedge src_clk);
    repeat (10) @(negedge dst_clk);
    if (num_push - accepted != Depth) begin
      tb_fail($sformatf(
              "%s: %0d elements accepted while stalled, Depth %0d", name, num_push - accepted, Depth
              ));
    end
    #(SrcHalfPeriod / 4);
    if (src_ready) tb_fail($sformatf("%s: src_ready_o high with the FIFO full", name));
    if (!dst_valid) tb_fail($sformatf("%s: dst_valid_o low with the FIFO full", name));
    for (int i = 0; i < k; i++) begin
      int unsigned pushed = num_push;
      int unsigned popped = num_pop;
      dst_credit = 1;
      wait (num_pop == popped + 1);
      if (src_ready) tb_fail($sformatf("%s: src_ready_o high at the pop edge", name));
      wait (src_ready === 1'b1);
      ret = src_edges - pop_edge_mark;
      if (ret < CrossMin || ret > CrossMax) begin
        tb_fail($sformatf(
                "%s: src_ready_o %0d source edges after the pop, not %0d..%0d",
                name,
                ret,
                CrossMin,
                CrossMax
                ));
      end
      if (ret < ret_min) ret_min = ret;
      if (ret > ret_max) ret_max = ret;
      wait (num_push == pushed + 1);
      repeat ($urandom_range(CrossMax + 2, CrossMax + 6)) @(negedge src_clk);
      repeat (CrossMax + 2) @(negedge dst_clk);
      if (num_push != pushed + 1) begin
        tb_fail($sformatf("%s: %0d elements accepted for one pop", name, num_push - pushed));
      end
      #(SrcHalfPeriod / 4);
      if (src_ready) tb_fail($sformatf("%s: src_ready_o high with the FIFO full", name));
    end
    if (model.size() != Depth) begin
      tb_fail($sformatf("%s: %0d elements held when full, Depth %0d", name, model.size(), Depth));
    end
    src_run = 1'b0;
    dst_pct = 100;
    dst_run = 1'b1;
    wait (model.size() == 0);
  endtask

  // Both sides always ready: transfers in RateWindow cycles of the slower clock, after the
  // first elements have crossed.
  task automatic probe_rate(output int unsigned transfers);
    int unsigned popped;
    src_pct = 100;
    dst_pct = 100;
    src_run = 1'b1;
    dst_run = 1'b1;
    repeat (4 * Depth + 10) @(negedge dst_clk);
    repeat (4 * Depth + 10) @(negedge src_clk);
    popped = num_pop;
    if (SrcHalfPeriod > DstHalfPeriod) repeat (RateWindow) @(negedge src_clk);
    else repeat (RateWindow) @(negedge dst_clk);
    transfers = num_pop - popped;
    if (CheckRate && (transfers + 2 < RateWindow)) begin
      tb_fail($sformatf("%s: %0d transfers in %0d slower cycles", name, transfers, RateWindow));
    end
  endtask

  initial begin : proc_test
    int unsigned cycles;
    int unsigned lat_min;
    int unsigned lat_max;
    int unsigned ret_min;
    int unsigned ret_max;
    int unsigned transfers;
    name = $sformatf("nj_cdc_fifo %0.2f/%0.2f ns Depth %0d PortFlags %0d DstHeadReg %0d",
                     2 * SrcHalfPeriod, 2 * DstHalfPeriod, Depth, PortFlags, DstHeadReg);
    tag = $sformatf("cdc_fifo_%0.0fps_to_%0.0fps", 2000 * SrcHalfPeriod, 2000 * DstHalfPeriod);
    if (Depth != 8) tag = $sformatf("%s_d%0d", tag, Depth);
    if (PortFlags) tag = {tag, "_portflags"};
    if (DstHeadReg) tag = {tag, "_headreg"};
    cycles = tb_cycles(2000);
    done_o = 1'b0;
    src_rst_n = 1'b0;
    dst_rst_n = 1'b0;
    src_valid = 1'b0;
    src_data = '0;
    dst_ready = 1'b0;
    src_run = 1'b0;
    dst_run = 1'b0;
    dst_credit = 0;
    src_pending = 1'b0;
    next_value = 24'h10_0000;
    num_push = 0;
    num_pop = 0;
    #(SrcHalfPeriod * 7);
    src_rst_n = 1'b1;
    #(DstHalfPeriod * 3);
    dst_rst_n = 1'b1;
    repeat (3) @(negedge src_clk);
    repeat (3) @(negedge dst_clk);
    probe_latency(8, lat_min, lat_max);
    $display("PERF %s_latency = %0d cycles", tag, lat_max);
    $display("%s: push to dst_valid_o %0d to %0d destination cycles", name, lat_min, lat_max);
    probe_full(6, ret_min, ret_max);
    $display("PERF %s_ready_return = %0d cycles", tag, ret_max);
    $display("%s: pop to src_ready_o %0d to %0d source cycles", name, ret_min, ret_max);
    probe_rate(transfers);
    $display("PERF %s_transfers_in_%0d_slower_cycles = %0d", tag, RateWindow, transfers);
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
