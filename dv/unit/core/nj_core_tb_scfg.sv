// nj_core_tb_scfg: model of the stream configuration port (register file of the streams).
//
// ready is a register drawn every cycle (75 percent); an accepted write stores wdata in
// register reg_idx of unit stream; an accepted read answers one cycle later with
// rsp.valid and the stored value. Registers start at 0. ready draws from a generator of
// its own (nj_tb_rand_pkg).
module nj_core_tb_scfg (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 valid_i,
    input  nj_pkg::nj_scfg_req_t req_i,
    output logic                 ready_o,
    output nj_pkg::nj_scfg_rsp_t rsp_o
);
  logic [31:0] regs[4][32];
  nj_tb_rand_pkg::nj_tb_rand rng_ready;

  initial rng_ready = new($sformatf("%m.ready"));

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_o <= 1'b0;
      rsp_o <= '0;
      for (int s = 0; s < 4; s++) for (int r = 0; r < 32; r++) regs[s][r] = '0;
    end else begin
      rsp_o <= '0;
      if (valid_i && ready_o) begin
        if (req_i.write) begin
          regs[req_i.stream][req_i.reg_idx] = req_i.wdata;
        end else begin
          rsp_o.valid <= 1'b1;
          rsp_o.rdata <= regs[req_i.stream][req_i.reg_idx];
        end
      end
      ready_o <= (rng_ready.urange(3) != 0);
    end
  end

endmodule
