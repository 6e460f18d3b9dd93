// nj_core_tb_offload: model of the FP subsystem side of the offload and sync interfaces.
//
// Every cycle with offload_valid_i is one offload (no ready, the core holds credits). The
// model logs it, returns its credit after 1 to +olat= (default 8) cycles (in order) and,
// for an FP load or store, pulses caq_pop_o with the credit. An offload with int_result
// gets exactly one sync response, in offload order, whose data is instr + op_a (so a
// program can predict it); sync_valid_o holds until sync_ready_i. fpss_idle_o is high
// while nothing is pending. More offloads in flight than OffloadDepth is a protocol error
// (credit overrun). Credit delays and sync gaps draw from generators of their own
// (nj_tb_rand_pkg). With +fp_hold the model stands for an FP subsystem that waits behind
// work which never completes until the core's debug abort (abort_i, rising edge): an frep
// with op_a >= HoldReps (a long loop: frep_active_o high) or the word HoldInstr (an
// operand that never arrives) holds every credit from then on; the abort returns them all
// (one per cycle, the discarded instructions) and counts in aborts_o.
module nj_core_tb_offload #(
    parameter int unsigned OffloadDepth = 8
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    offload_valid_i,
    input  nj_pkg::nj_offload_req_t offload_req_i,
    output logic                    credit_o,
    output logic                    sync_valid_o,
    output nj_pkg::nj_sync_rsp_t    sync_rsp_o,
    input  logic                    sync_ready_i,
    output logic                    fpss_idle_o,
    output logic                    caq_pop_o,
    output int unsigned             num_offloads_o,
    input  logic                    abort_i,
    output logic                    frep_active_o,
    output int unsigned             aborts_o,
    output logic                    proto_err_o
);
  import nj_pkg::*;

  typedef struct {
    longint unsigned due;
    logic            mem;
  } pend_t;

  pend_t           pend_q [$];
  nj_sync_rsp_t    sync_q [$];
  nj_offload_req_t log_q  [$];
  longint unsigned now;
  int unsigned     max_lat;
  bit              hold_en;
  bit              holding;
  logic            abort_q;
  // fmin.s f30, f30, f30: the instruction whose operand never arrives
  localparam logic [31:0] HoldInstr = 32'h29ef_0f53;
  localparam logic [31:0] HoldReps = 32'd1000;
  nj_tb_rand_pkg::nj_tb_rand rng_credit;
  nj_tb_rand_pkg::nj_tb_rand rng_sync;

  initial begin
    max_lat = 8;
    void'($value$plusargs("olat=%d", max_lat));
    hold_en = $test$plusargs("fp_hold");
    rng_credit = new($sformatf("%m.credit"));
    rng_sync   = new($sformatf("%m.sync"));
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q.delete();
      sync_q.delete();
      now = 0;
      credit_o <= 1'b0;
      caq_pop_o <= 1'b0;
      sync_valid_o <= 1'b0;
      sync_rsp_o <= '0;
      fpss_idle_o <= 1'b1;
      num_offloads_o <= 0;
      holding = 1'b0;
      abort_q <= 1'b0;
      frep_active_o <= 1'b0;
      aborts_o <= 0;
      proto_err_o <= 1'b0;
    end else begin
      now++;
      abort_q <= abort_i;
      if (abort_i && !abort_q) begin
        aborts_o <= aborts_o + 1;
        holding = 1'b0;
        frep_active_o <= 1'b0;
        foreach (pend_q[i]) pend_q[i].due = now;
      end
      if (offload_valid_i && hold_en) begin
        if ((offload_req_i.instr[6:0] == 7'h2b) && (offload_req_i.instr[14:13] == 2'b01) &&
            (offload_req_i.op_a >= HoldReps)) begin
          holding = 1'b1;
          frep_active_o <= 1'b1;
        end
        if (offload_req_i.instr == HoldInstr) holding = 1'b1;
      end
      if (offload_valid_i) begin
        pend_t p;
        logic [6:0] opc;
        opc = offload_req_i.instr[6:0];
        p.due = now + longint'(rng_credit.urange(max_lat, 1));
        if (pend_q.size() > 0 && p.due < pend_q[$].due) p.due = pend_q[$].due;
        p.mem = (opc == 7'h07) || (opc == 7'h27);
        pend_q.push_back(p);
        log_q.push_back(offload_req_i);
        num_offloads_o <= num_offloads_o + 1;
        if (pend_q.size() > OffloadDepth) proto_err_o <= 1'b1;
        if (offload_req_i.int_result) begin
          nj_sync_rsp_t s;
          s.rd = offload_req_i.instr[11:7];
          s.data = offload_req_i.instr + offload_req_i.op_a;
          s.discard = 1'b0;
          sync_q.push_back(s);
        end
      end
      credit_o  <= 1'b0;
      caq_pop_o <= 1'b0;
      if (pend_q.size() > 0 && pend_q[0].due <= now && !holding) begin
        credit_o  <= 1'b1;
        caq_pop_o <= pend_q[0].mem;
        void'(pend_q.pop_front());
      end
      if (sync_valid_o && sync_ready_i) void'(sync_q.pop_front());
      if (!(sync_valid_o && !sync_ready_i)) begin
        if (sync_q.size() > 0 && rng_sync.urange(3) != 0) begin
          sync_valid_o <= 1'b1;
          sync_rsp_o   <= sync_q[0];
        end else begin
          sync_valid_o <= 1'b0;
        end
      end
      fpss_idle_o <= (pend_q.size() == 0) && (sync_q.size() == 0) && !offload_valid_i;
    end
  end

endmodule
