// nj_fpss_checker: bound assertions of the FP subsystem (attached by nj_fpss_bind).
//
// Offload credits (a model of the core's credit count stays within 0 and the queue depth,
// no push into a full queue), sync handshake stability and slot accounting, FP LSU request
// stability and one response per granted request, late forwarding hitting the FPU output,
// register-file write ports never colliding, stream pops and reservations only when the
// stream allows them, one-hot stream strobes, FPU request stability, and the registered
// clock enables equal to the OR of the registers they replace.
module nj_fpss_checker #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    localparam int unsigned S = Cfg.NumStreams,
    localparam int unsigned QCntWidth = $clog2(Cfg.OffloadDepth + 1)
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    // offload and input queue
    input logic                   offload_valid_i,
    input logic                   offload_credit_o,
    input logic [QCntWidth-1:0]   q_count,
    input logic                   q_pop,
    input logic                   q_valid,
    // sync path
    input logic                   sync_valid_o,
    input logic                   sync_ready_i,
    input nj_pkg::nj_sync_rsp_t   sync_rsp_o,
    input logic                   sync_in_valid,
    input logic                   sync_in_ready,
    input logic                   wb_int_valid,
    input logic                   issue_sync_push,
    input logic [1:0]             sync_used,
    input logic [1:0]             int_inflight,
    input logic                   int_rd_push,
    input logic                   int_rd_ready,
    input logic                   int_rd_valid,
    // FP LSU TCDM master
    input logic                   tcdm_req_valid_o,
    input nj_pkg::nj_tcdm_req_t   tcdm_req_o,
    input logic                   tcdm_gnt_i,
    input nj_pkg::nj_tcdm_rsp_t   tcdm_rsp_i,
    input logic                   lsu_rsp_expected,
    // FPU
    input logic                   fpu_in_valid,
    input logic                   fpu_in_ready,
    input nj_fp_pkg::nj_fpu_req_t fpu_in_req,
    input logic                   fpu_out_valid,
    input nj_fp_pkg::nj_fpu_rsp_t fpu_out_rsp,
    input logic [2:0]             s1_fwd,
    input logic [3:0]             fpu_inflight,
    input logic                   s1_valid,
    input logic                   fpu_busy,
    input logic                   fpu_clk_en_o,
    // stream clock request
    input logic                   ssr_en,
    input logic                   flush_pending,
    input logic                   stream_clk_en_o,
    // register file write ports
    input logic                   wb_a_we,
    input logic [4:0]             wb_a_rd,
    input logic                   wb_b_we,
    input logic [4:0]             wb_b_rd,
    input logic                   trace_overflow,
    // streams
    input logic [S-1:0]           strm_rd_valid_i,
    input logic [S-1:0]           strm_rd_pop_o,
    input logic [S-1:0]           strm_wr_ready_i,
    input logic [S-1:0]           strm_wr_reserve_o,
    input logic [S-1:0]           strm_wr_push_o,
    // S0 and its registered stream classes
    input logic                   s0_valid,
    input nj_fpss_pkg::nj_fpss_dec_t s0_dec,
    input logic [2:0]             s0_src_used,
    input logic [2:0]             s0_src_strm,
    input logic                   s0_dst_strm,
    input logic                   s0_issue,
    input logic                   s0_dst_stream,
    input logic                   wb_a_eff,
    input logic                   wb_a_fp
);

  import nj_fpss_pkg::*;

  // Reset seen: the properties hold once the checker has seen its reset asserted. A reset
  // net that starts low has no falling edge, so the flops it resets (and this checker's
  // own state) keep random initial values up to the first clock edge, where a reset net
  // driven by a synchronizer flop may still show its random initial high value. A reset
  // never seen asserted while its clock runs fails the rst_seen assertion (never disabled).
  logic rst_seen_q;
  initial rst_seen_q = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin : proc_rst_seen
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  a_rst_seen :
  assert property (@(posedge clk_i) disable iff (1'b0)
      rst_ni && !rst_seen_q |=> !rst_ni || rst_seen_q)
  else $error("nj_fpss_checker: rst_ni high at two clock edges and never asserted");

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !rst_seen_q);

  // Model of the core's credits.
  int core_credits;
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_credit_model
    if (!rst_ni) begin
      core_credits <= int'(Cfg.OffloadDepth);
    end else begin
      core_credits <= core_credits + int'(offload_credit_o) - int'(offload_valid_i);
    end
  end

  a_credit_range :
  assert property (core_credits >= 0 && core_credits <= int'(Cfg.OffloadDepth))
  else $error("offload credits out of range: %0d", core_credits);
  a_offload_with_credit :
  assert property (offload_valid_i |-> core_credits > 0);
  a_queue_no_overflow :
  assert property (offload_valid_i |-> q_count < QCntWidth'(Cfg.OffloadDepth));
  a_queue_no_underflow :
  assert property (q_pop |-> q_valid);
  a_credit_per_pop :
  assert property (offload_credit_o |-> $past(q_pop && q_valid));

  // Sync path.
  a_sync_stable :
  assert property (sync_valid_o && !sync_ready_i |=> sync_valid_o && $stable(sync_rsp_o));
  a_sync_room :
  assert property (sync_in_valid |-> sync_in_ready);
  a_sync_one_source :
  assert property (!(wb_int_valid && issue_sync_push));
  a_int_rd_room :
  assert property (int_rd_push |-> int_rd_ready);
  a_int_rd_known :
  assert property (wb_int_valid |-> int_rd_valid);
  a_sync_slots :
  assert property (sync_used <= 2'd2 && int_inflight <= 2'd2);

  // FP LSU TCDM master: stable until granted, one response per grant.
  a_tcdm_stable :
  assert property (tcdm_req_valid_o && !tcdm_gnt_i |=> tcdm_req_valid_o && $stable(tcdm_req_o));
  a_tcdm_one_rsp :
  assert property (tcdm_rsp_i.valid == lsu_rsp_expected);

  // FPU request held until accepted; late forwarding finds the result on the FPU output.
  a_fpu_req_stable :
  assert property (fpu_in_valid && !fpu_in_ready |=> fpu_in_valid && $stable(
      fpu_in_req.op
  ) && $stable(
      fpu_in_req.tag
  ));
  a_fwd_hit :
  assert property (fpu_in_valid && (s1_fwd != 3'b000) |-> fpu_out_valid &&
                               (fpu_out_rsp.tag[6:5] == DestFp));
  a_fpu_inflight :
  assert property (fpu_out_valid |-> fpu_inflight != 4'd0);
  a_fpu_clk_en :
  assert property (fpu_clk_en_o == (s1_valid || fpu_busy));
  a_stream_clk_en :
  assert property (stream_clk_en_o == (ssr_en || flush_pending));
  a_int_result_counted :
  assert property (fpu_out_valid && (fpu_out_rsp.tag[6:5] == DestInt) |-> int_inflight != 2'd0);

  // Register file and trace.
  a_wb_ports_distinct :
  assert property (!(wb_a_we && wb_b_we && (wb_a_rd == wb_b_rd)));
  a_trace_room :
  assert property (!trace_overflow);

  // Streams: pops and reservations only when allowed, one-hot strobes.
  a_pop_valid :
  assert property ((strm_rd_pop_o & ~strm_rd_valid_i) == '0);
  a_reserve_ready :
  assert property ((strm_wr_reserve_o & ~strm_wr_ready_i) == '0);
  a_reserve_onehot :
  assert property ($onehot0(strm_wr_reserve_o));
  a_push_onehot :
  assert property ($onehot0(strm_wr_push_o));
  // The push strobes (the FPU's register) equal the valid-qualified decode of its tag.
  logic [S-1:0] strm_push_exp;
  a_push_valid :
  assert property (strm_wr_push_o == (fpu_out_valid ? strm_push_exp : '0));

  // The reservation strobe, built apart from the issue decision, equals issue && dst_stream
  // at the destination's stream; port A's effective write is the valid and its register term.
  logic [S-1:0] strm_reserve_exp;
  always_comb begin : proc_reserve_exp
    for (int unsigned k = 0; k < S; k++) begin
      strm_reserve_exp[k] = s0_issue && s0_dst_stream && (32'(s0_dec.rd) == k);
    end
  end
  a_reserve_issue :
  assert property (strm_wr_reserve_o == strm_reserve_exp);
  a_wb_a_split :
  assert property (wb_a_eff == (fpu_out_valid && wb_a_fp));

  // S0's registered source and destination classes equal their decode from S0's instruction.
  logic [2:0] s0_src_used_exp;
  logic [2:0] s0_src_strm_exp;
  logic       s0_dst_strm_exp;
  always_comb begin : proc_push_exp
    for (int unsigned k = 0; k < S; k++) begin
      strm_push_exp[k] = (fpu_out_rsp.tag[6:5] == DestStream) && (fpu_out_rsp.tag[1:0] == 2'(k));
    end
  end

  always_comb begin : proc_s0_classes_exp
    for (int unsigned j = 0; j < 3; j++) begin
      s0_src_used_exp[j] = s0_dec.use_rs[j] && ((s0_dec.kind == KindFpu) ||
          (s0_dec.kind == KindLoad) || (s0_dec.kind == KindStore) || (s0_dec.kind == KindMvXW));
      s0_src_strm_exp[j] = s0_src_used_exp[j] && (s0_dec.kind != KindStore) &&
          (32'(s0_dec.rs[j]) < S);
    end
    s0_dst_strm_exp = (s0_dec.kind == KindFpu) && s0_dec.fp_dest && (32'(s0_dec.rd) < S);
  end
  a_s0_classes :
  assert property (s0_valid |-> (s0_src_used == s0_src_used_exp) &&
                   (s0_src_strm == s0_src_strm_exp) && (s0_dst_strm == s0_dst_strm_exp));

endmodule
