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

  logic [Lanes-1:0] end_avail;

  always_comb begin : proc_end_avail
    for (int unsigned l = 0; l < Lanes; l++) begin
      end_avail[l] = (end_cnt_i[l] != '0) || lane_wr_end_i[l];
    end
  end

  a_src_valid_reg :
  assert property (@(posedge clk_i) disable iff (!rst_ni) src_valid_i == &lane_rsp_valid_i)
  else $error("dma tcdm: source valid register differs from the lanes' response valids");

  a_dst_ready_reg :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dst_ready_i == &lane_wr_ready_i)
  else $error("dma tcdm: destination ready register differs from the lanes' write readies");

  a_xfer_done_reg :
  assert property (@(posedge clk_i) disable iff (!rst_ni) xfer_done_i == &end_avail)
  else $error("dma tcdm: done register differs from the lanes' end tokens");

endmodule
