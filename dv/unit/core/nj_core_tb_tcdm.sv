// nj_core_tb_tcdm: TCDM model on the core's data port, written from the TCDM port protocol.
//
// Grant: combinational from req_valid_i and a grant-enable register drawn every cycle
// (probability GntPct percent, so a request may wait several cycles). The request is
// executed at its grant (in grant order) and answered exactly TcdmLatency = 2 cycles later
// through two response registers. Reads return the 64-bit word; full and partial writes
// merge by byte enables; LR, SC and the RV32A AMOs act on the half selected by be[4] and
// return the old word. One reservation (word granular): LR sets it, SC writes only when
// it matches and always clears it, any write or AMO to the reserved word clears it.
// Word addresses in [ErrLo, ErrHi) (bench error region) answer err; beyond the size err.
// The model flags a request that changes before its grant, an atomic whose byte enables
// are not one half, and a hart field other than the bench's hart index 0. The grant
// enable draws from a generator of its own (nj_tb_rand_pkg).
module nj_core_tb_tcdm #(
    parameter int unsigned Words = 16384,
    parameter logic [15:0] ErrLo = 16'h3F80,
    parameter logic [15:0] ErrHi = 16'h4000
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  int unsigned          gnt_pct_i,
    input  logic                 req_valid_i,
    input  nj_pkg::nj_tcdm_req_t req_i,
    output logic                 gnt_o,
    output nj_pkg::nj_tcdm_rsp_t rsp_o,
    output logic                 proto_err_o
);
  import nj_pkg::*;

  logic          [63:0] mem           [Words];
  logic                 gnt_en_q;
  nj_tcdm_rsp_t         rsp_s1_q;
  logic                 resv_valid;
  logic          [15:0] resv_addr;
  logic                 held_q;
  nj_tcdm_req_t         held_req_q;
  nj_tb_rand_pkg::nj_tb_rand rng_gnt;

  initial rng_gnt = new($sformatf("%m.grant"));

  initial for (int i = 0; i < Words; i++) mem[i] = 64'h0;

  function automatic void write_word64(int unsigned idx, logic [63:0] data);
    mem[idx] = data;
  endfunction

  assign gnt_o = req_valid_i && gnt_en_q;

  function automatic logic [31:0] amo_calc(nj_tcdm_amo_e op, logic [31:0] a, logic [31:0] b);
    case (op)
      TcdmAmoSwap: return b;
      TcdmAmoAdd:  return a + b;
      TcdmAmoXor:  return a ^ b;
      TcdmAmoAnd:  return a & b;
      TcdmAmoOr:   return a | b;
      TcdmAmoMin:  return ($signed(a) < $signed(b)) ? a : b;
      TcdmAmoMax:  return ($signed(a) > $signed(b)) ? a : b;
      TcdmAmoMinu: return (a < b) ? a : b;
      TcdmAmoMaxu: return (a > b) ? a : b;
      default:     return a;
    endcase
  endfunction

  // Executes one granted request and returns its response.
  function automatic nj_tcdm_rsp_t execute(nj_tcdm_req_t r);
    nj_tcdm_rsp_t rsp;
    logic [63:0] old;
    logic [31:0] half;
    logic [31:0] opnd;
    logic hi;
    rsp = '0;
    rsp.valid = 1'b1;
    if (r.addr >= Words) begin
      rsp.err = 1'b1;
      rsp.sc_fail = (r.amo == TcdmAmoSc);
      return rsp;
    end
    rsp.err = (r.addr >= ErrLo) && (r.addr < ErrHi);
    old = mem[r.addr];
    hi = r.be[4];
    half = hi ? old[63:32] : old[31:0];
    opnd = hi ? r.wdata[63:32] : r.wdata[31:0];
    rsp.rdata = old;
    if (rsp.err) begin
      rsp.sc_fail = (r.amo == TcdmAmoSc);
      return rsp;
    end
    case (r.amo)
      TcdmAmoNone: begin
        if (r.we) begin
          for (int b = 0; b < 8; b++) if (r.be[b]) old[8*b+:8] = r.wdata[8*b+:8];
          mem[r.addr] = old;
          if (resv_valid && resv_addr == r.addr) resv_valid = 1'b0;
        end
      end
      TcdmAmoLr: begin
        resv_valid = 1'b1;
        resv_addr  = r.addr;
      end
      TcdmAmoSc: begin
        if (resv_valid && resv_addr == r.addr) begin
          if (hi) old[63:32] = opnd;
          else old[31:0] = opnd;
          mem[r.addr] = old;
          rsp.sc_fail = 1'b0;
        end else begin
          rsp.sc_fail = 1'b1;
        end
        resv_valid = 1'b0;
      end
      default: begin
        if (hi) old[63:32] = amo_calc(r.amo, half, opnd);
        else old[31:0] = amo_calc(r.amo, half, opnd);
        mem[r.addr] = old;
        if (resv_valid && resv_addr == r.addr) resv_valid = 1'b0;
      end
    endcase
    return rsp;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gnt_en_q <= 1'b0;
      rsp_s1_q <= '0;
      rsp_o <= '0;
      resv_valid = 1'b0;
      resv_addr = '0;
      held_q <= 1'b0;
      held_req_q <= '0;
      proto_err_o <= 1'b0;
    end else begin
      gnt_en_q <= rng_gnt.chance(gnt_pct_i);
      rsp_o <= rsp_s1_q;
      if (gnt_o) rsp_s1_q <= execute(req_i);
      else rsp_s1_q <= '0;
      // Atomics name one 32-bit half (interfaces chapter); the hart field is the index.
      if (req_valid_i && req_i.amo != TcdmAmoNone && req_i.be != 8'h0f && req_i.be != 8'hf0)
        proto_err_o <= 1'b1;
      if (req_valid_i && req_i.hart != '0) proto_err_o <= 1'b1;
      // A request must stay stable from its first cycle until its grant.
      if (held_q && (!req_valid_i || req_i != held_req_q)) proto_err_o <= 1'b1;
      held_q <= req_valid_i && !gnt_o;
      held_req_q <= req_i;
    end
  end

endmodule
