// tb_common_cdc_hs: every payload crosses nj_cdc_handshake once and intact.
//
// The source offers random payloads with random gaps and changes src_data_i right after
// each transfer (the cell must have captured it); the destination applies random ready
// and compares each presented payload with the oldest one accepted. At most one transfer
// is open at a time, and every accepted payload is delivered by the end. Phase 3 resets
// both domains under traffic.
`timescale 1ns / 1ps

module tb_common_cdc_hs #(
    parameter int unsigned Id = 0,
    parameter realtime SrcHalfPeriod = 1.0ns,
    parameter realtime DstHalfPeriod = 1.25ns,
    parameter realtime DstOffset = 0.37ns
) (
    output logic done_o
);
  import tb_common_pkg::*;

  typedef struct packed {
    logic [7:0]  tag;
    logic [31:0] value;
  } data_t;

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

  nj_cdc_handshake #(
      .data_t(data_t)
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
  logic        run;
  logic        src_pending;
  int unsigned src_pct;
  int unsigned dst_pct;
  int unsigned num_src;
  int unsigned num_dst;
  int unsigned tag;
  string       name;

  initial begin : proc_src
    process::self().srandom(tb_seed(Id));
    forever begin
      @(negedge src_clk);
      if (!run) begin
        src_valid = 1'b0;
        src_pending = 1'b0;
        continue;
      end
      if (!src_pending) begin
        src_valid = tb_chance(src_pct);
        src_data  = {8'(tag), $urandom};
      end
      #(SrcHalfPeriod / 8);
      if (src_valid && src_ready && src_rst_n && run) begin
        model.push_back(src_data);
        tag++;
        num_src++;
        if (model.size() > 1) tb_fail({name, ": a second transfer accepted while one is open"});
        src_pending = 1'b0;
        // Change the input right after the capturing edge.
        @(posedge src_clk);
        #(SrcHalfPeriod / 8);
        src_data  = ~src_data;
        src_valid = 1'b0;
      end else begin
        src_pending = src_valid && src_rst_n && run;
      end
    end
  end

  initial begin : proc_dst
    process::self().srandom(tb_seed(Id + 1));
    forever begin
      @(negedge dst_clk);
      if (!run) begin
        dst_ready = 1'b0;
        continue;
      end
      dst_ready = tb_chance(dst_pct);
      #(DstHalfPeriod / 8);
      if (dst_valid && dst_rst_n && run) begin
        if (model.size() == 0) tb_fail({name, ": payload presented twice or never sent"});
        if (dst_data !== model[0]) begin
          tb_fail($sformatf("%s: payload %h, expected %h", name, dst_data, model[0]));
        end
        if (dst_ready) begin
          void'(model.pop_front());
          num_dst++;
        end
      end
    end
  end

  initial begin : proc_test
    int unsigned cycles;
    name = $sformatf("nj_cdc_handshake %0.2f/%0.2f ns", 2 * SrcHalfPeriod, 2 * DstHalfPeriod);
    cycles = tb_cycles(2000);
    done_o = 1'b0;
    src_rst_n = 1'b0;
    dst_rst_n = 1'b0;
    src_valid = 1'b0;
    src_data = '0;
    dst_ready = 1'b0;
    run = 1'b0;
    src_pending = 1'b0;
    num_src = 0;
    num_dst = 0;
    tag = 0;
    #(SrcHalfPeriod * 5);
    src_rst_n = 1'b1;
    #(DstHalfPeriod * 3);
    dst_rst_n = 1'b1;
    repeat (3) @(negedge src_clk);
    src_pct = 100;
    dst_pct = 100;
    run = 1'b1;
    repeat (cycles / 2) @(negedge src_clk);
    src_pct = 50;
    dst_pct = 40;
    repeat (cycles) @(negedge src_clk);
    for (int r = 0; r < 3; r++) begin
      repeat ($urandom_range(20, 80)) @(negedge src_clk);
      #(SrcHalfPeriod * ($urandom_range(5, 95) / 50.0));
      src_rst_n = 1'b0;
      dst_rst_n = 1'b0;
      run = 1'b0;
      model.delete();
      repeat (3) @(negedge src_clk);
      repeat (3) @(negedge dst_clk);
      src_rst_n = 1'b1;
      #(DstHalfPeriod * 0.7);
      dst_rst_n = 1'b1;
      repeat (3) @(negedge src_clk);
      repeat (3) @(negedge dst_clk);
      run = 1'b1;
    end
    repeat (cycles / 2) @(negedge src_clk);
    src_pct = 0;
    dst_pct = 100;
    repeat (40) @(negedge src_clk);
    repeat (40) @(negedge dst_clk);
    if (model.size() != 0) tb_fail({name, ": payload accepted but not delivered"});
    if (num_dst < 50) tb_fail($sformatf("%s: only %0d payloads delivered", name, num_dst));
    $display("%s: %0d payloads accepted, %0d delivered", name, num_src, num_dst);
    done_o = 1'b1;
  end

endmodule
