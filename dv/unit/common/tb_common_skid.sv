// tb_common_skid: test of nj_skid_buffer against an in-order scoreboard.
//
// From the header: one transfer per cycle in steady state with one cycle of latency,
// out_valid_o/out_data_o and in_ready_o leave registers (in_ready_o must not respond to
// out_ready_i within a cycle), and when the output stalls one more element is caught.
// Phase 1 streams with no stall and measures throughput and latency; phase 2 applies
// random valid and random backpressure and checks that every element arrives once, in
// order; phase 3 resets under traffic. The source keeps valid and data until accepted.
`timescale 1ns / 1ps

module tb_common_skid #(
    parameter int unsigned Id = 0,
    parameter realtime HalfPeriod = 1.0ns
) (
    output logic done_o
);
  import tb_common_pkg::*;

  typedef logic [31:0] data_t;

  logic  clk;
  logic  rst_n;
  logic  in_valid;
  logic  in_ready;
  data_t in_data;
  logic  out_valid;
  logic  out_ready;
  data_t out_data;

  initial clk = 1'b0;
  always #(HalfPeriod) clk = !clk;

  nj_skid_buffer #(
      .data_t(data_t)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data)
  );

  data_t       model[$];
  logic        in_pending;
  data_t       next_value;
  int unsigned num_in;
  int unsigned num_out;
  int unsigned cycle;
  int unsigned first_in_cycle;
  int unsigned first_out_cycle;

  task automatic step(int unsigned in_pct, int unsigned out_pct);
    logic ready_before;
    @(negedge clk);
    cycle++;
    if (!in_pending) begin
      in_valid = tb_chance(in_pct);
      in_data  = next_value;
    end
    // in_ready_o is a register output: toggling out_ready_i must not move it.
    out_ready = 1'b0;
    #(HalfPeriod / 16);
    ready_before = in_ready;
    out_ready = 1'b1;
    #(HalfPeriod / 16);
    if (in_ready !== ready_before) begin
      tb_fail("nj_skid_buffer: in_ready_o depends combinationally on out_ready_i");
    end
    out_ready = tb_chance(out_pct);
    #(HalfPeriod / 16);
    if (out_valid !== (model.size() != 0)) begin
      tb_fail($sformatf(
              "nj_skid_buffer: out_valid_o %b with %0d elements held", out_valid, model.size()));
    end
    if (out_valid && (out_data !== model[0])) begin
      tb_fail($sformatf("nj_skid_buffer: out_data_o %h, expected %h", out_data, model[0]));
    end
    if (model.size() > 2) begin
      tb_fail("nj_skid_buffer: more than two elements accepted");
    end
    if (out_valid && out_ready) begin
      void'(model.pop_front());
      if (num_out == 0) first_out_cycle = cycle;
      num_out++;
    end
    if (in_valid && in_ready) begin
      model.push_back(in_data);
      if (num_in == 0) first_in_cycle = cycle;
      num_in++;
      next_value++;
    end
    in_pending = in_valid && !in_ready;
  endtask

  initial begin : proc_test
    int unsigned cycles;
    process::self().srandom(tb_seed(Id));
    cycles = tb_cycles(2000);
    done_o = 1'b0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    in_pending = 1'b0;
    next_value = 32'h1000_0000;
    cycle = 0;
    num_in = 0;
    num_out = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // Phase 1: never stalled.
    repeat (200) step(100, 100);
    if (first_out_cycle != first_in_cycle + 1) begin
      tb_fail($sformatf(
              "nj_skid_buffer: latency %0d cycles, expected 1", first_out_cycle - first_in_cycle));
    end
    if (num_out != 199) begin
      tb_fail($sformatf("nj_skid_buffer: %0d outputs in 199 cycles without a stall", num_out));
    end
    $display("PERF skid_buffer_latency = %0d cycles", first_out_cycle - first_in_cycle);
    $display("PERF skid_buffer_cycles_for_199_transfers = %0d cycles", 199 * 199 / num_out);
    // Phase 2: random valid and backpressure.
    repeat (cycles) step(70, 50);
    repeat (cycles) step(100, 30);
    repeat (cycles) step(40, 100);
    // Phase 3: reset under traffic.
    for (int r = 0; r < 4; r++) begin
      repeat ($urandom_range(5, 30)) step(80, 40);
      @(posedge clk);
      #(HalfPeriod / 3);
      rst_n = 1'b0;
      in_valid = 1'b0;
      in_pending = 1'b0;
      model.delete();
      #(HalfPeriod / 16);
      if (out_valid !== 1'b0) tb_fail("nj_skid_buffer: out_valid_o high during reset");
      // Held over a rising edge: Verilator evaluates disable iff of the bound checkers
      // only at the clock, so a shorter pulse would leave their attempts running.
      @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;
    end
    repeat (cycles / 2) step(60, 60);
    while (model.size() != 0) step(0, 100);
    step(0, 100);
    if (out_valid) tb_fail("nj_skid_buffer: element left after draining");
    $display("nj_skid_buffer: %0d in, %0d out", num_in, num_out);
    done_o = 1'b1;
  end

endmodule
