// tb_common_sram_tp: nj_tech_sram_tp against a word-array model.
//
// From the header: a write takes effect at the clock edge; a read's data shows from the
// next cycle on and is held until the next read; a read and a write of the same address in
// one cycle return the old word. Every word is written first, then random reads and
// writes (often to the same address in one cycle) are checked every cycle.
`timescale 1ns / 1ps

module tb_common_sram_tp #(
    parameter int unsigned Words = 64,
    parameter int unsigned Width = 64,
    parameter int unsigned Id = 0,
    parameter realtime HalfPeriod = 1.0ns
) (
    output logic done_o
);
  import tb_common_pkg::*;

  localparam int unsigned AddrWidth = (Words > 1) ? $clog2(Words) : 1;
  typedef logic [Width-1:0] word_t;
  typedef logic [AddrWidth-1:0] addr_t;

  logic  clk;
  logic  wr_req;
  addr_t wr_addr;
  word_t wr_data;
  logic  rd_req;
  addr_t rd_addr;
  word_t rd_data;

  initial clk = 1'b0;
  always #(HalfPeriod) clk = !clk;

  nj_tech_sram_tp #(
      .Words(Words),
      .Width(Width)
  ) u_dut (
      .clk_i    (clk),
      .wr_req_i (wr_req),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .rd_req_i (rd_req),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
  );

  word_t       model          [Words];
  word_t       expected_rdata;
  logic        rdata_known;
  int unsigned num_read;
  int unsigned num_same;
  string       name;

  function automatic word_t random_word();
    word_t value;
    for (int unsigned i = 0; i < Width; i++) value[i] = 1'($urandom);
    return value;
  endfunction

  function automatic addr_t random_addr();
    if (tb_chance(50)) return addr_t'($urandom_range(3));
    return addr_t'($urandom_range(Words - 1));
  endfunction

  task automatic step(int unsigned wr_pct, int unsigned rd_pct, int unsigned same_pct);
    @(negedge clk);
    wr_req  = tb_chance(wr_pct);
    wr_addr = random_addr();
    wr_data = random_word();
    rd_req  = tb_chance(rd_pct);
    rd_addr = tb_chance(same_pct) ? wr_addr : random_addr();
    #(HalfPeriod / 8);
    if (rdata_known && rd_data !== expected_rdata) begin
      tb_fail($sformatf("%s: rd_data_o %h, expected %h", name, rd_data, expected_rdata));
    end
    if (rd_req) begin
      expected_rdata = model[rd_addr];
      rdata_known = 1'b1;
      num_read++;
      if (wr_req && wr_addr == rd_addr) num_same++;
    end
    if (wr_req) model[wr_addr] = wr_data;
  endtask

  initial begin : proc_test
    int unsigned cycles;
    process::self().srandom(tb_seed(Id));
    name = $sformatf("nj_tech_sram_tp %0dx%0d", Words, Width);
    cycles = tb_cycles(2000);
    done_o = 1'b0;
    wr_req = 1'b0;
    rd_req = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    rdata_known = 1'b0;
    num_read = 0;
    num_same = 0;
    repeat (2) @(negedge clk);
    for (int unsigned a = 0; a < Words; a++) begin
      @(negedge clk);
      wr_req = 1'b1;
      wr_addr = addr_t'(a);
      wr_data = random_word();
      model[a] = wr_data;
    end
    @(negedge clk);
    wr_req = 1'b0;
    repeat (cycles) step(50, 60, 30);
    repeat (cycles / 2) step(100, 20, 50);
    repeat (cycles / 2) step(20, 100, 10);
    repeat (4) step(0, 0, 0);
    if (num_same == 0) tb_fail({name, ": no same-address read and write"});
    $display("%s: %0d reads, %0d same-address read and write", name, num_read, num_same);
    done_o = 1'b1;
  end

endmodule
