// nj_dma_agen: 3-D address generator of the DMA back end.
//
// Pops a descriptor from the queue and emits its rows, one per cycle: row (i, j) starts at
// base + j*stride2 + i*stride1 on each side, built from additions only (row += stride1,
// plane += stride2). After the last row, or as soon as the transfer is killed (abort or an
// error), it emits the transfer's end token and no further rows. The next descriptor is
// popped in the cycle after the end token leaves, so rows of the next transfer are emitted
// while the previous one still moves data.
// Latency: the first row two cycles after the descriptor is at the queue head.
// Handshakes: desc valid/ready (pop of the queue FIFO); row valid/ready from an output
// register, payload stable while not taken.
module nj_dma_agen (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // descriptor queue
    input  logic                                       desc_valid_i,
    output logic                                       desc_ready_o,
    input  nj_dma_pkg::nj_dma_desc_t                   desc_i,
    // killed transfers, by tag
    input  logic                 [nj_dma_pkg::NumTags-1:0] kill_i,
    // rows and end tokens
    output logic                                       row_valid_o,
    input  logic                                       row_ready_i,
    output nj_dma_pkg::nj_dma_row_t                    row_o
);

  import nj_dma_pkg::*;

  typedef enum logic [1:0] {
    AgenIdle,  // waiting for a descriptor
    AgenRows,  // emitting rows
    AgenEnd    // emitting the end token
  } agen_state_e;

  agen_state_e state_q;
  agen_state_e state_d;
  nj_dma_desc_t desc_q;
  logic [31:0] src_row_q;
  logic [31:0] dst_row_q;
  logic [31:0] src_plane_q;
  logic [31:0] dst_plane_q;
  logic [RepsWidth-1:0] rows_left_q;  // rows after the current one in this plane
  logic [RepsWidth-1:0] planes_left_q;  // planes after the current one
  logic out_valid_q;
  nj_dma_row_t out_q;
  logic out_free;
  logic killed;
  logic emit_row;
  logic emit_end;
  logic load_desc;
  logic last_row;

  assign out_free = !out_valid_q || row_ready_i;
  assign killed = kill_i[desc_q.seq[TagWidth-1:0]];
  assign last_row = (rows_left_q == '0) && (planes_left_q == '0);
  assign emit_row = out_free && (state_q == AgenRows) && !killed;
  assign emit_end = out_free && ((state_q == AgenEnd) || ((state_q == AgenRows) && killed));
  assign load_desc = (state_q == AgenIdle) && desc_valid_i;
  assign desc_ready_o = (state_q == AgenIdle);

  always_comb begin : proc_state_next
    state_d = state_q;
    if (load_desc) begin
      state_d = AgenRows;
    end else if (emit_end) begin
      state_d = AgenIdle;
    end else if (emit_row && last_row) begin
      state_d = AgenEnd;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ctrl_regs
    if (!rst_ni) begin
      state_q     <= AgenIdle;
      out_valid_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (emit_row || emit_end) begin
        out_valid_q <= 1'b1;
      end else if (row_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // Descriptor and row addresses.
  always_ff @(posedge clk_i) begin : proc_addr_regs
    if (load_desc) begin
      desc_q        <= desc_i;
      src_row_q     <= desc_i.stage.src;
      dst_row_q     <= desc_i.stage.dst;
      src_plane_q   <= desc_i.stage.src;
      dst_plane_q   <= desc_i.stage.dst;
      rows_left_q   <= desc_i.stage.reps1 - 1'b1;
      planes_left_q <= desc_i.stage.reps2 - 1'b1;
    end else if (emit_row) begin
      if (rows_left_q != '0) begin
        rows_left_q <= rows_left_q - 1'b1;
        src_row_q   <= src_row_q + desc_q.stage.src_stride1;
        dst_row_q   <= dst_row_q + desc_q.stage.dst_stride1;
      end else if (planes_left_q != '0) begin
        planes_left_q <= planes_left_q - 1'b1;
        rows_left_q   <= desc_q.stage.reps1 - 1'b1;
        src_plane_q   <= src_plane_q + desc_q.stage.src_stride2;
        dst_plane_q   <= dst_plane_q + desc_q.stage.dst_stride2;
        src_row_q     <= src_plane_q + desc_q.stage.src_stride2;
        dst_row_q     <= dst_plane_q + desc_q.stage.dst_stride2;
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_out_reg
    if (emit_row || emit_end) begin
      out_q.end_xfer <= emit_end;
      out_q.seq      <= desc_q.seq;
      out_q.to_tcdm  <= desc_q.to_tcdm;
      out_q.src      <= src_row_q;
      out_q.dst      <= dst_row_q;
      out_q.len      <= desc_q.stage.len;
    end
  end

  // The set travels in the completion-order FIFO, not with the rows.
  logic unused_set;
  assign unused_set = ^desc_q.set;

  assign row_valid_o = out_valid_q;
  assign row_o = out_q;

endmodule
