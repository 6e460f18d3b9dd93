// nj_stream_checker: bound assertions of a stream unit (attached by nj_stream_bind).
//
// TCDM requests on both ports stable until granted, their valids equal to the queues' heads
// to present, one response per presented grant on the own port, the read credit
// invariant, lend requests read-only, port selection of index fetches (a lend request
// only when the partner's port mux allows it and no index fetch is outstanding on the own
// port, and the other way round; one index word per cycle), the index credit bound, the
// shadow job never overwritten, and configuration read data exactly one cycle after a read
// is accepted, and the registered active_o equal to its combinational definition.
module nj_stream_checker #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    localparam int unsigned IdxCrWidth = $clog2(Cfg.StreamFifoDepth + 1),
    localparam int unsigned RdCrWidth = $clog2(Cfg.StreamFifoDepth + 2),
    localparam int unsigned StoreDepth = (Cfg.StreamFifoDepth > Cfg.StreamWrFifoDepth) ?
        Cfg.StreamFifoDepth : Cfg.StreamWrFifoDepth,
    localparam int unsigned CntWidth = $clog2(StoreDepth + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    // TCDM master, own port
    input logic                  tcdm_req_valid_o,
    input nj_pkg::nj_tcdm_req_t  tcdm_req_o,
    input logic                  tcdm_gnt_i,
    input nj_pkg::nj_tcdm_rsp_t  tcdm_rsp_i,
    input logic                  rsp_expected,
    input logic                  req_valid_ref,
    input logic                  lend_valid_ref,
    // index fetches, partner's port
    input logic                  lend_req_valid_o,
    input nj_pkg::nj_tcdm_req_t  lend_req_o,
    input logic                  lend_gnt_i,
    input logic                  lend_ok_i,
    input logic                  lend_load,
    input logic                  own_idx_pending,
    input logic                  lend_pending,
    input logic                  req_load_idx,
    input logic                  own_word_valid,
    input logic                  lend_word_valid,
    input logic [IdxCrWidth-1:0] idx_credit_used,
    input logic [RdCrWidth-1:0]  rd_credit_used,
    input logic [1:0]            held_req,
    input logic                  held_stage0,
    input logic                  held_stage1,
    input logic                  held_inreg,
    input logic [CntWidth-1:0]   held_fifo,
    // configuration
    input logic                  scfg_valid_i,
    input logic                  scfg_ready_o,
    input nj_pkg::nj_scfg_req_t  scfg_req_i,
    input nj_pkg::nj_scfg_rsp_t  scfg_rsp_o,
    input logic                  launch,
    input logic                  agen_free,
    input logic                  shadow_valid,
    // status
    input logic                  active_o,
    input logic                  active_ref
);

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
  else $error("nj_stream_checker: rst_ni high at two clock edges and never asserted");

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !rst_seen_q);

  // TCDM handshakes.
  a_req_stable :
  assert property (tcdm_req_valid_o && !tcdm_gnt_i |=> tcdm_req_valid_o && $stable(tcdm_req_o));
  a_one_rsp :
  assert property (tcdm_rsp_i.valid == rsp_expected);
  // The request valids are registers of their own: a queued request's head entry that is
  // presented (own port: not marked bad; partner's port: every entry).
  a_req_valid_reg :
  assert property (tcdm_req_valid_o == req_valid_ref);
  a_lend_valid_reg :
  assert property (lend_req_valid_o == lend_valid_ref);
  a_lend_req_stable :
  assert property (lend_req_valid_o && !lend_gnt_i |=> lend_req_valid_o && $stable(lend_req_o));
  a_lend_gnt_valid :
  assert property (lend_gnt_i |-> lend_req_valid_o);
  a_lend_read_only :
  assert property (lend_req_valid_o |-> !lend_req_o.we && lend_req_o.amo == nj_pkg::TcdmAmoNone);

  // Port selection of index fetches.
  a_lend_load_ok :
  assert property (lend_load |-> lend_ok_i && !own_idx_pending);
  a_own_idx_load :
  assert property (req_load_idx |-> !lend_pending);
  a_one_fetch_port :
  assert property (!(own_idx_pending && lend_pending));
  a_one_word :
  assert property (!(own_word_valid && lend_word_valid));
  // Read credit invariant: credits in use equal the data reads held in the request queue,
  // the grant record (dropped or not), the input register and the FIFO of a read job, so a
  // data response never arrives without a credit.
  a_rd_credit_invariant :
  assert property (32'(rd_credit_used) == 32'(held_req[0]) + 32'(held_req[1]) +
                                          32'(held_stage0) + 32'(held_stage1) +
                                          32'(held_inreg) + 32'(held_fifo));
  a_idx_credit_bound :
  assert property (idx_credit_used <= IdxCrWidth'(Cfg.StreamFifoDepth));

  a_shadow_kept :
  assert property (launch && !agen_free |-> !shadow_valid);
  a_scfg_rsp :
  assert property (scfg_rsp_o.valid == $past(scfg_valid_i && scfg_ready_o && !scfg_req_i.write));

  // active_o is loaded from its next state: the same value as the expression of its
  // definition, in the same cycle.
  a_active_reg :
  assert property (active_o == active_ref)
  else $error("stream: active_o %0b, its definition %0b", active_o, active_ref);

endmodule
