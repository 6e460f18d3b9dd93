// nj_stream_rdata_checker: bound assertions of a stream unit's data side.
//
// FIFO never overflowing or underflowing, the read credit bound (StreamFifoDepth + 1; the
// invariant itself is checked in nj_stream_checker, where the request register and the
// grant record are visible), the input register kept only while the FIFO is full and never overwritten, write slots within
// StreamWrFifoDepth, the FIFO used in one direction at a time, and pops, reservations and
// pushes only when the unit allows them.
module nj_stream_rdata_checker #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    localparam int unsigned RdDepth = Cfg.StreamFifoDepth,
    localparam int unsigned WrDepth = Cfg.StreamWrFifoDepth,
    localparam int unsigned StoreDepth = (RdDepth > WrDepth) ? RdDepth : WrDepth,
    localparam int unsigned CntWidth = $clog2(StoreDepth + 1),
    localparam int unsigned RdCrWidth = $clog2(RdDepth + 2)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 flush_i,
    input logic                 fifo_push,
    input logic                 fifo_pop,
    input logic [CntWidth-1:0]  fifo_count,
    input logic [RdCrWidth-1:0] rd_credit_used,
    input logic                 inreg_keep,
    input logic                 rsp_take,
    input logic [CntWidth-1:0]  wr_resv,
    input logic                 mode_wr,
    input logic                 rd_valid_o,
    input logic                 rd_pop_i,
    input logic                 wr_ready_o,
    input logic                 wr_reserve_i,
    input logic                 wr_push_i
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
  else $error("nj_stream_rdata_checker: rst_ni high at two clock edges and never asserted");

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !rst_seen_q); a_fifo_no_overflow :
  assert property (fifo_push && !flush_i |-> (fifo_count < CntWidth'(StoreDepth)) || fifo_pop);
  a_fifo_no_underflow :
  assert property (fifo_pop && !flush_i |-> fifo_count != '0);
  a_fifo_bound :
  assert property (fifo_count <= CntWidth'(StoreDepth));
  a_rd_credit_bound :
  assert property (rd_credit_used <= RdCrWidth'(RdDepth + 1));
  a_inreg_keep_full :
  assert property (inreg_keep |-> fifo_count == CntWidth'(StoreDepth) && !rsp_take);
  a_resv_bound :
  assert property (!mode_wr || (CntWidth + 1)'(wr_resv) + (CntWidth + 1)'(fifo_count) <=
                                  (CntWidth + 1)'(WrDepth));
  a_one_direction :
  assert property (mode_wr |-> rd_credit_used == '0);

  a_pop_valid :
  assert property (rd_pop_i |-> rd_valid_o);
  a_reserve_ready :
  assert property (wr_reserve_i |-> wr_ready_o);
  a_push_reserved :
  assert property (wr_push_i |-> (wr_resv != '0) || wr_reserve_i);

endmodule
