// nj_power_tb_axi_sub: AXI4 subordinate memory of the power bench (64-bit words, INCR,
// responses in order). AW and AR ready are random (ready_pct_i percent high); W is accepted
// for the oldest accepted AW; B follows the last W beat, and the first R beat the AR, after
// a latency drawn from [0, lat_max_i] cycles; R beats may have gaps. Valid and payload are
// held until ready. Outstanding state is dropped at reset; the memory keeps its contents.
// With ErrUpper, B and every R beat of a transaction whose start address lies in the upper
// half of a 256-byte window carry SLVERR (writes are still performed).
`timescale 1ns / 1ps
module nj_power_tb_axi_sub #(
    parameter bit ErrUpper = 1'b0
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  int unsigned         ready_pct_i,
    input  int unsigned         lat_max_i,
    input  nj_pkg::nj_axi_req_t req_i,
    output nj_pkg::nj_axi_rsp_t rsp_o
);
  import nj_pkg::*;

  typedef struct {
    logic [31:0] addr;
    int unsigned len;
    logic [7:0]  id;
    longint unsigned due;
  } txn_t;

  // Random draws of this model, from a generator of its own (nj_tb_rand_pkg).
  nj_tb_rand_pkg::nj_tb_rand rng;
  initial rng = new($sformatf("%m"));

  logic [63:0]     mem[logic [28:0]];
  txn_t            awq[$];
  txn_t            bq[$];
  txn_t            arq[$];
  int unsigned     w_beat;
  int unsigned     r_beat;
  longint unsigned cycle;
  logic            aw_ready_q;
  logic            ar_ready_q;
  logic            w_rand_q;
  int unsigned     awq_n;

  assign rsp_o.aw_ready = aw_ready_q;
  assign rsp_o.ar_ready = ar_ready_q;
  assign rsp_o.w_ready  = (awq_n != 0) && w_rand_q;

  function automatic logic [63:0] rd_word(logic [31:0] addr);
    return mem.exists(addr[31:3]) ? mem[addr[31:3]] : {addr, ~addr};
  endfunction

  function automatic nj_axi_resp_e resp_of(logic [31:0] addr);
    return (ErrUpper && addr[7]) ? AxiRespSlverr : AxiRespOkay;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin : proc_sub
    if (!rst_ni) begin
      awq.delete();
      bq.delete();
      arq.delete();
      w_beat = 0;
      r_beat = 0;
      cycle  = 0;
      awq_n <= 0;
      aw_ready_q <= 1'b0;
      ar_ready_q <= 1'b0;
      w_rand_q <= 1'b0;
      rsp_o.b_valid <= 1'b0;
      rsp_o.b <= '0;
      rsp_o.r_valid <= 1'b0;
      rsp_o.r <= '0;
    end else begin
      cycle++;
      if (req_i.aw_valid && aw_ready_q) begin
        awq.push_back('{req_i.aw.addr, req_i.aw.len, req_i.aw.id, 0});
      end
      if (req_i.w_valid && rsp_o.w_ready) begin
        automatic logic [31:0] a = awq[0].addr + 32'(w_beat * 8);
        automatic logic [63:0] old = rd_word(a);
        for (int b = 0; b < 8; b++) begin
          if (req_i.w.strb[b]) old[8*b+:8] = req_i.w.data[8*b+:8];
        end
        mem[a[31:3]] = old;
        if (req_i.w.last != (w_beat == awq[0].len)) begin
          $display("ERROR t=%0t: %m: WLAST on beat %0d of len %0d", $time, w_beat, awq[0].len);
        end
        if (w_beat == awq[0].len) begin
          automatic txn_t t = awq.pop_front();
          t.due = cycle + longint'(rng.urange(lat_max_i));
          bq.push_back(t);
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if (rsp_o.b_valid && req_i.b_ready) void'(bq.pop_front());
      if (req_i.ar_valid && ar_ready_q) begin
        arq.push_back('{req_i.ar.addr, req_i.ar.len, req_i.ar.id,
                      cycle + longint'(rng.urange(lat_max_i))});
      end
      if (rsp_o.r_valid && req_i.r_ready) begin
        if (r_beat == arq[0].len) begin
          void'(arq.pop_front());
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
      awq_n <= awq.size();
      aw_ready_q <= (rng.urange(99) < ready_pct_i);
      ar_ready_q <= (rng.urange(99) < ready_pct_i);
      w_rand_q <= (rng.urange(99) < ready_pct_i);
      // B and R: a presented response stays until its handshake.
      if (!(rsp_o.b_valid && !req_i.b_ready)) begin
        rsp_o.b_valid <= (bq.size() != 0) && (bq[0].due <= cycle);
        if (bq.size() != 0) rsp_o.b <= '{id: bq[0].id, resp: resp_of(bq[0].addr)};
      end
      if (!(rsp_o.r_valid && !req_i.r_ready)) begin
        rsp_o.r_valid <= (arq.size() != 0) && (arq[0].due <= cycle) && (rng.urange(
            99
        ) < ready_pct_i);
        if (arq.size() != 0) begin
          rsp_o.r.id   <= arq[0].id;
          rsp_o.r.data <= rd_word(arq[0].addr + 32'(r_beat * 8));
          rsp_o.r.resp <= resp_of(arq[0].addr);
          rsp_o.r.last <= (r_beat == arq[0].len);
        end
      end
    end
  end

endmodule
