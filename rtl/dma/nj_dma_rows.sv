// nj_dma_rows: the DMA engine's row fan-out, from the address generator into four row FIFOs.
//
// Every row and end token goes to the realignment row FIFO; by its direction a row also goes
// to the FIFOs of the sides that move it: an AXI-to-TCDM row to the AXI read side, a
// TCDM-to-AXI row to the TCDM read side and the AXI write side. An end token also goes to
// the AXI write side of a TCDM-to-AXI transfer, whose end marker closes the transfer's B
// responses. A row is taken only when every FIFO it goes to has room, and then enters all of
// them in the same cycle. The realignment and TCDM read row FIFOs are nj_dma_head_fifo
// (valid and head leave registers: their consumers are block macros); the AXI read and
// write row FIFOs are nj_fifo without fall-through.
// Latency: a row taken in cycle t is at each of its FIFOs' pop sides in cycle t+1.
// Handshakes: row valid/ready in (row_ready_o from the FIFOs' push readies and the row's
// direction and end flag, not from row_valid_i); valid/ready on each FIFO's pop side.
module nj_dma_rows #(
    parameter int unsigned RealignRows = 20,
    parameter int unsigned SideRows = 4
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // rows and end tokens from the address generator
    input  logic                    row_valid_i,
    output logic                    row_ready_o,
    input  nj_dma_pkg::nj_dma_row_t row_i,
    // realignment row FIFO, pop side: every row and end token
    output logic                    realign_row_valid_o,
    input  logic                    realign_row_ready_i,
    output nj_dma_pkg::nj_dma_row_t realign_row_o,
    // AXI read row FIFO, pop side: rows of AXI-to-TCDM transfers, no end tokens
    output logic                    axi_rd_row_valid_o,
    input  logic                    axi_rd_row_ready_i,
    output nj_dma_pkg::nj_dma_row_t axi_rd_row_o,
    // TCDM read row FIFO, pop side: rows of TCDM-to-AXI transfers, no end tokens
    output logic                    tcdm_rd_row_valid_o,
    input  logic                    tcdm_rd_row_ready_i,
    output nj_dma_pkg::nj_dma_row_t tcdm_rd_row_o,
    // AXI write row FIFO, pop side: rows and end tokens of TCDM-to-AXI transfers
    output logic                    axi_wr_row_valid_o,
    input  logic                    axi_wr_row_ready_i,
    output nj_dma_pkg::nj_dma_row_t axi_wr_row_o
);

  import nj_dma_pkg::*;

  if ((RealignRows < 1) || (SideRows < 1)) begin : gen_depth_check
    $error("nj_dma_rows: every row FIFO needs at least one entry");
  end

  logic need_axi_rd;
  logic need_tcdm_rd;
  logic need_axi_wr;
  logic row_push;
  logic ra_row_ready;
  logic axi_rd_row_ready;
  logic tcdm_rd_row_ready;
  logic axi_wr_row_ready;

  // Source rows go to the side that reads; the write splitter also takes end tokens, whose
  // end markers close the transfer's B responses.
  assign need_axi_rd = !row_i.end_xfer && row_i.to_tcdm;
  assign need_tcdm_rd = !row_i.end_xfer && !row_i.to_tcdm;
  assign need_axi_wr = !row_i.to_tcdm;
  assign row_ready_o = ra_row_ready && (!need_axi_rd || axi_rd_row_ready) &&
                       (!need_tcdm_rd || tcdm_rd_row_ready) &&
                       (!need_axi_wr || axi_wr_row_ready);
  assign row_push = row_valid_i && row_ready_o;

  nj_dma_head_fifo #(
      .data_t(nj_dma_row_t),
      .Depth (RealignRows)
  ) u_ra_rows (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(row_push),
      .push_ready_o(ra_row_ready),
      .push_data_i (row_i),
      .pop_valid_o (realign_row_valid_o),
      .pop_ready_i (realign_row_ready_i),
      .pop_data_o  (realign_row_o)
  );

  nj_fifo #(
      .data_t(nj_dma_row_t),
      .Depth (SideRows)
  ) u_axi_rd_rows (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(row_push && need_axi_rd),
      .push_ready_o(axi_rd_row_ready),
      .push_data_i (row_i),
      .pop_valid_o (axi_rd_row_valid_o),
      .pop_ready_i (axi_rd_row_ready_i),
      .pop_data_o  (axi_rd_row_o),
      .count_o     ()
  );

  nj_dma_head_fifo #(
      .data_t(nj_dma_row_t),
      .Depth (SideRows)
  ) u_tcdm_rd_rows (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(row_push && need_tcdm_rd),
      .push_ready_o(tcdm_rd_row_ready),
      .push_data_i (row_i),
      .pop_valid_o (tcdm_rd_row_valid_o),
      .pop_ready_i (tcdm_rd_row_ready_i),
      .pop_data_o  (tcdm_rd_row_o)
  );

  nj_fifo #(
      .data_t(nj_dma_row_t),
      .Depth (SideRows)
  ) u_axi_wr_rows (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(row_push && need_axi_wr),
      .push_ready_o(axi_wr_row_ready),
      .push_data_i (row_i),
      .pop_valid_o (axi_wr_row_valid_o),
      .pop_ready_i (axi_wr_row_ready_i),
      .pop_data_o  (axi_wr_row_o),
      .count_o     ()
  );

endmodule
