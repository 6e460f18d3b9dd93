// nj_cluster_periph_demux: splits one hart's peripheral port between the control block and
// the DMA front end.
//
// A request whose address has addr[19:12] == 8'h81 (the DMA window) goes to the DMA front
// end, every other request to the control block (which answers err outside its window).
// Responses return in request order: the demux switches target only when no response is
// outstanding, and forwards the response of the target that has requests outstanding.
// Latency: none (valid, ready and the response pass through; ready and the responses
// leave registers in the targets). Handshakes: nj_mem32 valid/ready requests, responses
// with valid and no back-pressure.
module nj_cluster_periph_demux #(
    parameter int unsigned MaxOutstanding = 3
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // from the hart
    input  logic                  hart_req_valid_i,
    input  nj_pkg::nj_mem32_req_t hart_req_i,
    output logic                  hart_req_ready_o,
    output nj_pkg::nj_mem32_rsp_t hart_rsp_o,
    // to the control block
    output logic                  ctrl_req_valid_o,
    output nj_pkg::nj_mem32_req_t ctrl_req_o,
    input  logic                  ctrl_req_ready_i,
    input  nj_pkg::nj_mem32_rsp_t ctrl_rsp_i,
    // to the DMA front end
    output logic                  dma_req_valid_o,
    output nj_pkg::nj_mem32_req_t dma_req_o,
    input  logic                  dma_req_ready_i,
    input  nj_pkg::nj_mem32_rsp_t dma_rsp_i
);

  localparam int unsigned CntWidth = $clog2(MaxOutstanding + 1);

  logic [CntWidth-1:0] outstanding_q;
  logic target_dma_q;  // target of the outstanding requests
  logic sel_dma;
  logic may_issue;
  logic req_fire;
  logic rsp_valid;

  assign sel_dma = (hart_req_i.addr[19:12] == nj_dma_pkg::DmaWindowSel);
  assign may_issue = ((outstanding_q == '0) || (target_dma_q == sel_dma)) &&
                     (outstanding_q != CntWidth'(MaxOutstanding));

  assign ctrl_req_valid_o = hart_req_valid_i && may_issue && !sel_dma;
  assign dma_req_valid_o = hart_req_valid_i && may_issue && sel_dma;
  assign ctrl_req_o = hart_req_i;
  assign dma_req_o = hart_req_i;
  assign hart_req_ready_o = may_issue && (sel_dma ? dma_req_ready_i : ctrl_req_ready_i);
  assign req_fire = hart_req_valid_i && hart_req_ready_o;

  // Only the target with requests outstanding can answer.
  assign hart_rsp_o = target_dma_q ? dma_rsp_i : ctrl_rsp_i;
  assign rsp_valid = hart_rsp_o.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_outstanding
    if (!rst_ni) begin
      outstanding_q <= '0;
      target_dma_q  <= 1'b0;
    end else begin
      if (req_fire && !rsp_valid) begin
        outstanding_q <= outstanding_q + 1'b1;
      end else if (!req_fire && rsp_valid) begin
        outstanding_q <= outstanding_q - 1'b1;
      end
      if (req_fire) begin
        target_dma_q <= sel_dma;
      end
    end
  end

endmodule
