// tb_common_rst_sync: nj_rst_sync assertion, deassertion and test bypass.
//
// From the header: rst_no follows rst_ni low at once (asynchronous assertion, also for a
// pulse shorter than a cycle and with the clock stopped), rises two clk_i edges after
// rst_ni rises (low after the first edge, high after the second), and in test mode
// (test_en_i) equals rst_ni at all times. A synchronous request (req_i) asserts rst_no two
// edges after it rises and releases it two edges after it falls.
`timescale 1ns / 1ps

module tb_common_rst_sync #(
    parameter int unsigned Id = 0,
    parameter realtime HalfPeriod = 1.0ns
) (
    output logic done_o
);
  import tb_common_pkg::*;

  logic clk;
  logic clk_run;
  logic rst_n;
  logic req;
  logic test_en;
  logic rst_out_n;

  initial begin
    clk = 1'b0;
    forever begin
      #(HalfPeriod);
      if (clk_run || clk) clk = !clk;
    end
  end

  nj_rst_sync u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (req),
      .test_en_i(test_en),
      .rst_no   (rst_out_n)
  );

  task automatic expect_out(logic value, string what);
    #(HalfPeriod / 32);
    if (rst_out_n !== value) begin
      tb_fail($sformatf("nj_rst_sync: rst_no %b, expected %b %s", rst_out_n, value, what));
    end
  endtask

  // A random point of the cycle, at least 5% of a phase away from either clock edge.
  task automatic random_point();
    if (tb_chance(50)) @(posedge clk);
    else @(negedge clk);
    #(HalfPeriod * ($urandom_range(5, 95) / 100.0));
  endtask

  initial begin : proc_test
    process::self().srandom(tb_seed(Id));
    done_o = 1'b0;
    clk_run = 1'b1;
    test_en = 1'b0;
    req = 1'b0;
    rst_n = 1'b0;
    expect_out(1'b0, "in reset");
    repeat (3) @(negedge clk);
    for (int k = 0; k < 40; k++) begin
      // Release at a random point of the cycle.
      random_point();
      rst_n = 1'b1;
      expect_out(1'b0, "right after the release");
      @(posedge clk);
      expect_out(1'b0, "after the first edge");
      @(negedge clk);
      expect_out(1'b0, "before the second edge");
      @(posedge clk);
      expect_out(1'b1, "after the second edge");
      repeat ($urandom_range(1, 5)) @(posedge clk);
      expect_out(1'b1, "while released");
      // Assertion at a random point, at once.
      random_point();
      rst_n = 1'b0;
      expect_out(1'b0, "right after the assertion");
      if (k % 4 == 1) begin
        // A pulse shorter than a cycle still resets the chain.
        #(HalfPeriod / 2);
        rst_n = 1'b1;
        expect_out(1'b0, "after a short pulse");
        @(posedge clk);
        expect_out(1'b0, "one edge after a short pulse");
        rst_n = 1'b0;
        expect_out(1'b0, "asserted again");
      end
      repeat ($urandom_range(0, 3)) @(negedge clk);
    end
    // Synchronous requests: two edges to assert, two to release.
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    for (int k = 0; k < 10; k++) begin
      random_point();
      if (!clk) @(posedge clk);
      @(negedge clk);
      req = 1'b1;
      @(posedge clk);
      expect_out(1'b1, "one edge after the request");
      @(posedge clk);
      expect_out(1'b0, "two edges after the request");
      repeat ($urandom_range(0, 3)) @(posedge clk);
      @(negedge clk);
      req = 1'b0;
      @(posedge clk);
      expect_out(1'b0, "one edge after the request fell");
      @(posedge clk);
      expect_out(1'b1, "two edges after the request fell");
    end
    rst_n = 1'b0;
    expect_out(1'b0, "power-on reset after requests");
    // Assertion with the clock stopped.
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    expect_out(1'b1, "before stopping the clock");
    clk_run = 1'b0;
    #(HalfPeriod * 6);
    rst_n = 1'b0;
    expect_out(1'b0, "with the clock stopped");
    // Test mode: rst_no follows rst_ni directly, with or without a clock.
    test_en = 1'b1;
    for (int k = 0; k < 20; k++) begin
      #(HalfPeriod * ($urandom_range(5, 95) / 50.0));
      rst_n = !rst_n;
      expect_out(rst_n, "in test mode");
      if (k == 10) clk_run = 1'b1;
    end
    test_en = 1'b0;
    rst_n = 1'b0;
    expect_out(1'b0, "leaving test mode");
    clk_run = 1'b1;
    done_o = 1'b1;
  end

endmodule
