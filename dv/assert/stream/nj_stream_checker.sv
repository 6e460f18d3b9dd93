// nj_stream_checker: bound assertions of a stream unit (attached by nj_stream_bind).
//
// TCDM request stable until granted and one response per presented grant, FIFO never
// overflowing or underflowing, read credits within the FIFO depth, pops and reservations
// only when the unit allows them, pushes only into reserved slots, the shadow job never
// overwritten, configuration read data exactly one cycle after a read is accepted, and the
// FIFO used in one direction at a time.
module nj_stream_checker #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    localparam int unsigned Depth = Cfg.StreamFifoDepth,
    localparam int unsigned CntWidth = $clog2(Depth + 1)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    // TCDM master
    input logic                 tcdm_req_valid_o,
    input nj_pkg::nj_tcdm_req_t tcdm_req_o,
    input logic                 tcdm_gnt_i,
    input nj_pkg::nj_tcdm_rsp_t tcdm_rsp_i,
    input logic                 rsp_expected,
    // FIFO and credits
    input logic                 fifo_push,
    input logic                 fifo_pop,
    input logic [CntWidth-1:0]  fifo_count,
    input logic [CntWidth:0]    rd_used,
    input logic [CntWidth-1:0]  wr_resv,
    input logic                 mode_wr,
    input logic                 flush_i,
    // FP subsystem side
    input logic                 rd_valid_o,
    input logic                 rd_pop_i,
    input logic                 wr_ready_o,
    input logic                 wr_reserve_i,
    input logic                 wr_push_i,
    // configuration
    input logic                 scfg_valid_i,
    input logic                 scfg_ready_o,
    input nj_pkg::nj_scfg_req_t scfg_req_i,
    input nj_pkg::nj_scfg_rsp_t scfg_rsp_o,
    input logic                 launch,
    input logic                 agen_free,
    input logic                 shadow_valid
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_req_stable :
  assert property (tcdm_req_valid_o && !tcdm_gnt_i |=> tcdm_req_valid_o && $stable(tcdm_req_o));
  a_one_rsp :
  assert property (tcdm_rsp_i.valid == rsp_expected);

  a_fifo_no_overflow :
  assert property (fifo_push && !flush_i |-> (fifo_count < CntWidth'(Depth)) || fifo_pop);
  a_fifo_no_underflow :
  assert property (fifo_pop && !flush_i |-> fifo_count != '0);
  a_fifo_bound :
  assert property (fifo_count <= CntWidth'(Depth));
  a_credit_bound :
  assert property (rd_used <= (CntWidth + 1)'(Depth));
  a_resv_bound :
  assert property ((CntWidth + 1)'(wr_resv) + (CntWidth + 1)'(fifo_count) <=
                                  (CntWidth + 1)'(Depth));
  a_one_direction :
  assert property (mode_wr |-> rd_used == '0);

  a_pop_valid :
  assert property (rd_pop_i |-> rd_valid_o);
  a_reserve_ready :
  assert property (wr_reserve_i |-> wr_ready_o);
  a_push_reserved :
  assert property (wr_push_i |-> (wr_resv != '0) || wr_reserve_i);

  a_shadow_kept :
  assert property (launch && !agen_free |-> !shadow_valid);
  a_scfg_rsp :
  assert property (scfg_rsp_o.valid == $past(scfg_valid_i && scfg_ready_o && !scfg_req_i.write));

endmodule
