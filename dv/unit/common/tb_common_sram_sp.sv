// tb_common_sram_sp: nj_tech_sram_sp against a word-array model, with fault injection.
//
// From the header: one access per cycle; a read's data shows from the next cycle on and is
// held until the next read (writes, idle cycles and flips do not move it); inject_flip
// XORs its mask into the stored word at the next clock edge, and a write to the same word
// in that cycle wins. Every word is written first, then random reads, writes and flips
// (addresses biased to a few hot words) are checked every cycle.
`timescale 1ns / 1ps

module tb_common_sram_sp #(
    parameter int unsigned Words = 64,
    parameter int unsigned Width = 72,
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
  logic  req;
  logic  we;
  addr_t addr;
  word_t wdata;
  word_t rdata;

  initial clk = 1'b0;
  always #(HalfPeriod) clk = !clk;

  nj_tech_sram_sp #(
      .Words(Words),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  word_t       model          [Words];
  word_t       expected_rdata;
  logic        rdata_known;
  int unsigned num_read;
  int unsigned num_flip;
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

  // One cycle; flip_pct is the chance of an injected flip, flip_same forces it onto the
  // word being written.
  task automatic step(int unsigned req_pct, int unsigned we_pct, int unsigned flip_pct,
                      logic flip_same);
    logic  flip;
    addr_t flip_addr;
    word_t flip_mask;
    @(negedge clk);
    req = tb_chance(req_pct);
    we = tb_chance(we_pct);
    addr = random_addr();
    wdata = random_word();
    flip = tb_chance(flip_pct);
    flip_addr = (flip_same && req && we) ? addr : random_addr();
    flip_mask = word_t'(1) << $urandom_range(Width - 1);
    if (tb_chance(30)) flip_mask |= word_t'(1) << $urandom_range(Width - 1);
    // A read of the flipped word in the flip cycle is not specified: moved elsewhere.
    if (flip && req && !we && addr == flip_addr) addr = addr + 1'b1;
    if (flip) begin
      u_dut.inject_flip(flip_addr, flip_mask);
      num_flip++;
    end
    #(HalfPeriod / 8);
    if (rdata_known && rdata !== expected_rdata) begin
      tb_fail($sformatf("%s: rdata_o %h, expected %h", name, rdata, expected_rdata));
    end
    if (req && !we) begin
      expected_rdata = model[addr];
      rdata_known = 1'b1;
      num_read++;
    end
    if (flip) model[flip_addr] ^= flip_mask;
    if (req && we) model[addr] = wdata;
  endtask

  initial begin : proc_test
    int unsigned cycles;
    process::self().srandom(tb_seed(Id));
    name = $sformatf("nj_tech_sram_sp %0dx%0d", Words, Width);
    cycles = tb_cycles(2000);
    done_o = 1'b0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    rdata_known = 1'b0;
    num_read = 0;
    num_flip = 0;
    repeat (2) @(negedge clk);
    for (int unsigned a = 0; a < Words; a++) begin
      @(negedge clk);
      req = 1'b1;
      we = 1'b1;
      addr = addr_t'(a);
      wdata = random_word();
      model[a] = wdata;
    end
    // Read after write of each word, then hold over idle and write cycles.
    for (int unsigned a = 0; a < Words; a += 7) begin
      @(negedge clk);
      req = 1'b1;
      we = 1'b0;
      addr = addr_t'(a);
      @(negedge clk);
      req = 1'b0;
      #(HalfPeriod / 8);
      if (rdata !== model[a]) tb_fail($sformatf("%s: read of word %0d after write", name, a));
      expected_rdata = model[a];
      rdata_known = 1'b1;
      repeat (3) step(100, 100, 0, 1'b0);
    end
    repeat (cycles) step(70, 40, 5, 1'b0);
    repeat (cycles / 4) step(90, 60, 20, 1'b1);
    repeat (cycles / 4) step(30, 20, 10, 1'b0);
    // Read back every word after the flips.
    for (int unsigned a = 0; a < Words; a++) begin
      @(negedge clk);
      req = 1'b1;
      we = 1'b0;
      addr = addr_t'(a);
      #(HalfPeriod / 8);
      if (rdata_known && rdata !== expected_rdata) tb_fail($sformatf("%s: final read", name));
      expected_rdata = model[a];
    end
    @(negedge clk);
    req = 1'b0;
    #(HalfPeriod / 8);
    if (rdata !== expected_rdata) tb_fail($sformatf("%s: final read of the last word", name));
    $display("%s: %0d reads, %0d flips", name, num_read, num_flip);
    done_o = 1'b1;
  end

endmodule
