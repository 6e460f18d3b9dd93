// nj_core_tb_mem32: model of a 32-bit memory port (peripheral port or external path).
//
// Request: valid/ready; ready is a register drawn every cycle (probability ReadyPct
// percent). An accepted request is executed at acceptance and queued with a random
// latency of 1 to MaxLat cycles; responses leave a register in request order, one per
// cycle, never back-pressured. Storage is a sparse word map. Addresses in [ErrLo, ErrHi)
// answer err (writes dropped). At most MaxOutstanding requests are accepted; more is a
// protocol error, as is a payload that changes while valid waits for ready. Every accepted
// write is reported on wr_*_o for one cycle (bench control registers and tohost). Ready and
// latency draw from generators of their own (nj_tb_rand_pkg).
module nj_core_tb_mem32 #(
    parameter logic [31:0] ErrLo = 32'hE000_0000,
    parameter logic [31:0] ErrHi = 32'hF000_0000,
    parameter int unsigned MaxOutstanding = 8
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  int unsigned           ready_pct_i,
    input  int unsigned           max_lat_i,
    input  logic                  req_valid_i,
    input  nj_pkg::nj_mem32_req_t req_i,
    output logic                  req_ready_o,
    output nj_pkg::nj_mem32_rsp_t rsp_o,
    output logic                  wr_valid_o,
    output logic           [31:0] wr_addr_o,
    output logic           [31:0] wr_data_o,
    output logic                  proto_err_o
);
  import nj_pkg::*;

  typedef struct {
    longint unsigned due;
    logic [31:0]     rdata;
    logic            err;
  } pend_t;

  logic            [31:0] mem        [logic [29:0]];
  pend_t                  pend_q     [$];
  longint unsigned        now;
  longint unsigned        last_due;
  logic                   held_q;
  nj_mem32_req_t          held_req_q;
  nj_tb_rand_pkg::nj_tb_rand rng_ready;
  nj_tb_rand_pkg::nj_tb_rand rng_lat;

  initial begin
    rng_ready = new($sformatf("%m.ready"));
    rng_lat   = new($sformatf("%m.latency"));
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

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_ready_o <= 1'b0;
      rsp_o <= '0;
      pend_q.delete();
      now = 0;
      last_due = 0;
      wr_valid_o <= 1'b0;
      wr_addr_o <= '0;
      wr_data_o <= '0;
      held_q <= 1'b0;
      held_req_q <= '0;
      proto_err_o <= 1'b0;
    end else begin
      now++;
      wr_valid_o <= 1'b0;
      if (req_valid_i && req_ready_o) begin
        pend_t p;
        longint unsigned due;
        if (pend_q.size() >= MaxOutstanding) proto_err_o <= 1'b1;
        p.err = (req_i.addr >= ErrLo) && (req_i.addr < ErrHi);
        p.rdata = p.err ? 32'hDEAD_BEEF : read_word(req_i.addr);
        if (req_i.we && !p.err) write_word(req_i.addr, req_i.wdata, req_i.be);
        if (req_i.we) begin
          wr_valid_o <= 1'b1;
          wr_addr_o  <= req_i.addr;
          wr_data_o  <= req_i.wdata;
        end
        due = now + longint'(rng_lat.urange(max_lat_i > 0 ? max_lat_i : 1, 1));
        // In order: never before the previous response.
        if (due <= last_due) due = last_due + 1;
        last_due = due;
        p.due = due;
        pend_q.push_back(p);
      end
      if (held_q && (!req_valid_i || req_i != held_req_q)) proto_err_o <= 1'b1;
      held_q <= req_valid_i && !req_ready_o;
      held_req_q <= req_i;
      req_ready_o <= rng_ready.chance(ready_pct_i);
      rsp_o <= '0;
      if (pend_q.size() > 0 && pend_q[0].due <= now) begin
        rsp_o.valid <= 1'b1;
        rsp_o.rdata <= pend_q[0].rdata;
        rsp_o.err   <= pend_q[0].err;
        void'(pend_q.pop_front());
      end
    end
  end

endmodule
