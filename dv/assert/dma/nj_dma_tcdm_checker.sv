// nj_dma_tcdm_checker: the registered outputs of the DMA's TCDM lanes (nj_dma_tcdm).
//
// Each output that is a register loaded with its next value equals the expression over
// the lanes it replaces, in every cycle: src_valid_o the AND of the lanes' response valids,
// dst_ready_o the AND of their write readies, xfer_done_o the AND over the lanes of an end
// token held in the lane's counter or returned in this cycle.
module nj_dma_tcdm_checker #(
    parameter int unsigned Lanes       = 8,
    parameter int unsigned EndCntWidth = 4
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic                                    src_valid_i,
    input logic [Lanes-1:0]                        lane_rsp_valid_i,
    input logic                                    dst_ready_i,
    input logic [Lanes-1:0]                        lane_wr_ready_i,
    input logic                                    xfer_done_i,
    input logic [Lanes-1:0][EndCntWidth-1:0]       end_cnt_i,
    input logic [Lanes-1:0]                        lane_wr_end_i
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
  else $error("nj_dma_tcdm_checker: rst_ni high at two clock edges and never asserted");

  logic [Lanes-1:0] end_avail;

  always_comb begin : proc_end_avail
    for (int unsigned l = 0; l < Lanes; l++) begin
      end_avail[l] = (end_cnt_i[l] != '0) || lane_wr_end_i[l];
    end
  end

  a_src_valid_reg :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      src_valid_i == &lane_rsp_valid_i)
  else $error("dma tcdm: source valid register differs from the lanes' response valids");

  a_dst_ready_reg :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      dst_ready_i == &lane_wr_ready_i)
  else $error("dma tcdm: destination ready register differs from the lanes' write readies");

  a_xfer_done_reg :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) xfer_done_i == &end_avail)
  else $error("dma tcdm: done register differs from the lanes' end tokens");

endmodule
