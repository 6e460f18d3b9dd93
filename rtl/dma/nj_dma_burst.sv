// nj_dma_burst: splits the rows of one AXI side into AXI4 INCR bursts.
//
// A row [addr, addr + len) becomes bursts of BeatBytes-byte beats, each starting at the
// beat-aligned address of its first byte and ending at the row's end or at a 4 KiB
// boundary, whichever is first (a 4 KiB page holds at most 256 beats, checked at
// elaboration, so the AXI4 burst length limit never binds). End tokens pass through as end
// markers. One burst per cycle; the narrow first and last beats are handled by the strobes
// of the W path and by the realignment.
// Latency: the first burst of a row one cycle after the row is taken.
// Handshakes: row valid/ready in; burst valid/ready out from an output register.
module nj_dma_burst #(
    parameter int unsigned BeatBytes = 64
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // rows of this side (addr = the row's address on this side)
    input  logic                      row_valid_i,
    output logic                      row_ready_o,
    input  logic                      row_end_i,
    input  nj_dma_pkg::nj_dma_seq_t   row_seq_i,
    input  logic               [31:0] row_addr_i,
    input  logic               [31:0] row_len_i,
    // bursts
    output logic                      burst_valid_o,
    input  logic                      burst_ready_i,
    output nj_dma_pkg::nj_dma_burst_t burst_o
);

  import nj_dma_pkg::*;

  localparam int unsigned OffWidth = $clog2(BeatBytes);
  localparam int unsigned PageBits = 12;

  if ((BeatBytes < 8) || ((BeatBytes & (BeatBytes - 1)) != 0)) begin : gen_beat_check
    $error("nj_dma_burst: BeatBytes must be a power of two of at least 8");
  end
  if (BeatBytes * 256 < 4096) begin : gen_page_check
    $error("nj_dma_burst: a 4 KiB page must not exceed the AXI4 burst length limit");
  end

  logic busy_q;
  nj_dma_seq_t seq_q;
  logic [31:0] cur_q;  // next byte of the row
  logic [31:0] left_q;  // bytes of the row not yet in a burst
  logic out_valid_q;
  nj_dma_burst_t out_q;
  logic out_free;
  logic take_row;
  logic pass_end;
  logic emit;
  logic [PageBits:0] to_page;  // bytes from cur_q to the next 4 KiB boundary, 1 to 4096
  logic last_burst;
  logic [PageBits:0] burst_bytes;
  logic [PageBits:0] burst_span;
  logic [PageBits-OffWidth:0] burst_beats;

  assign out_free = !out_valid_q || burst_ready_i;
  assign take_row = !busy_q && row_valid_i && out_free;
  assign pass_end = take_row && row_end_i;
  assign emit = busy_q && out_free;
  assign row_ready_o = !busy_q && out_free;

  always_comb begin : proc_split
    to_page = (PageBits + 1)'(1 << PageBits) - {1'b0, cur_q[PageBits-1:0]};
    last_burst = (left_q[31:PageBits+1] == '0) && (left_q[PageBits:0] <= to_page);
    burst_bytes = last_burst ? left_q[PageBits:0] : to_page;
    // Bytes from the beat-aligned start to the burst's end, rounded up to whole beats.
    burst_span = burst_bytes + (PageBits + 1)'(cur_q[OffWidth-1:0]) +
                 (PageBits + 1)'(BeatBytes - 1);
    burst_beats = burst_span[PageBits:OffWidth];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ctrl_regs
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (take_row && !row_end_i) begin
        busy_q <= 1'b1;
      end else if (emit && last_burst) begin
        busy_q <= 1'b0;
      end
      if (emit || pass_end) begin
        out_valid_q <= 1'b1;
      end else if (burst_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_row_regs
    if (take_row) begin
      seq_q  <= row_seq_i;
      cur_q  <= row_addr_i;
      left_q <= row_len_i;
    end else if (emit) begin
      cur_q  <= {cur_q[31:PageBits] + 1'b1, {PageBits{1'b0}}};
      left_q <= left_q - 32'(to_page);
    end
  end

  always_ff @(posedge clk_i) begin : proc_out_reg
    if (emit || pass_end) begin
      out_q.end_xfer <= pass_end;
      out_q.seq      <= pass_end ? row_seq_i : seq_q;
      out_q.addr     <= {cur_q[31:OffWidth], {OffWidth{1'b0}}};
      out_q.len      <= 8'(burst_beats - 1'b1);
    end
  end

  // The span's bits below the beat size are the rounding remainder.
  logic unused_span;
  assign unused_span = ^burst_span[OffWidth-1:0];

  assign burst_valid_o = out_valid_q;
  assign burst_o = out_q;

endmodule
