// nj_core_tb_imem: instruction memory model on the core's fetch port.
//
// Answers fetch_req_i in the same cycle (combinational, as the L0 does on a hit). A miss
// register drawn every cycle withholds the answer with probability MissPct percent, in
// bursts of 1 to 4 cycles, so the core holds its PC and retries. Fetches in the error
// region [ErrLo, ErrHi) answer with err (the L1 refill-error line). fence.i: while
// flush_i is high the model counts a random 1 to 8 cycles and pulses flush_done_o once.
// Storage is a word map loaded from the program image (`load`); external-path writes of
// the program (write_word) update it, as code and data share external memory. The misses
// and the flush delay draw from generators of their own (nj_tb_rand_pkg).
module nj_core_tb_imem #(
    parameter logic [31:0] ErrLo = 32'h8008_0000,
    parameter logic [31:0] ErrHi = 32'h8010_0000
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  int unsigned           miss_pct_i,
    input  nj_pkg::nj_fetch_req_t fetch_req_i,
    output nj_pkg::nj_fetch_rsp_t fetch_rsp_o,
    input  logic                  flush_i,
    output logic                  flush_done_o
);

  logic [31:0] mem[logic [29:0]];
  logic        miss_q;
  int unsigned miss_left;
  int unsigned flush_cnt;
  logic        flush_seen;
  nj_tb_rand_pkg::nj_tb_rand rng_miss;
  nj_tb_rand_pkg::nj_tb_rand rng_flush;

  initial begin
    rng_miss  = new($sformatf("%m.miss"));
    rng_flush = new($sformatf("%m.flush"));
  end

  function automatic void write_word(logic [31:0] addr, logic [31:0] data, logic [3:0] be);
    logic [31:0] old;
    old = mem.exists(addr[31:2]) ? mem[addr[31:2]] : 32'h0;
    for (int b = 0; b < 4; b++) if (be[b]) old[8*b+:8] = data[8*b+:8];
    mem[addr[31:2]] = old;
  endfunction

  function automatic logic [31:0] read_word(logic [31:0] addr);
    return mem.exists(addr[31:2]) ? mem[addr[31:2]] : 32'h0;
  endfunction

  always_comb begin
    fetch_rsp_o.valid = fetch_req_i.valid && !miss_q;
    fetch_rsp_o.instr = read_word(fetch_req_i.addr);
    fetch_rsp_o.err = (fetch_req_i.addr >= ErrLo) && (fetch_req_i.addr < ErrHi);
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_q <= 1'b0;
      miss_left = 0;
      flush_cnt = 0;
      flush_seen = 1'b0;
      flush_done_o <= 1'b0;
    end else begin
      if (miss_left > 0) begin
        miss_left--;
        miss_q <= 1'b1;
      end else if (miss_pct_i != 0 && rng_miss.chance(miss_pct_i)) begin
        miss_left = rng_miss.urange(3);
        miss_q <= 1'b1;
      end else begin
        miss_q <= 1'b0;
      end
      flush_done_o <= 1'b0;
      if (flush_i && !flush_seen) begin
        flush_seen = 1'b1;
        flush_cnt  = rng_flush.urange(1, 8);
      end else if (flush_seen && flush_cnt > 0) begin
        flush_cnt--;
        if (flush_cnt == 0) flush_done_o <= 1'b1;
      end else if (flush_seen && !flush_i) begin
        flush_seen = 1'b0;
      end
    end
  end

endmodule
