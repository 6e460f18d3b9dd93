// nj_dma_realign: byte realignment between source beats and destination beats.
//
// Per row, with a = src mod B and d = dst mod B (B = DataWidth/8 bytes per beat), the row
// spans ns = ceil((a+len)/B) source beats and nd = ceil((d+len)/B) destination beats.
// Destination beat k is bytes [o, o+B) of the 2B-byte window {source beat m, source beat
// m-1}: o = B-(d-a) and m = k when d >= a; o = a-d and m = k+1 otherwise (one source beat is
// taken before the first output). When the source beats of the row run out, the last
// destination beat comes from the held beat alone. Strobes cover the row's bytes only.
// The source of a row is the AXI read engine (AXI to TCDM) or the TCDM lanes (TCDM to AXI).
// End tokens pass through. Stages: row preparation (P), control (C, registers the window),
// word shift by o/8 (S1), byte shift by o mod 8 (S2, the output register).
// Latency: a destination beat leaves S2 three cycles after its last source beat is taken.
// Throughput: one destination beat per cycle. Handshakes: rows, source beats and
// destination beats valid/ready; source readies do not depend on source valids.
module nj_dma_realign #(
    parameter int unsigned DataWidth = 512
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // rows and end tokens
    input  logic                                   row_valid_i,
    output logic                                   row_ready_o,
    input  nj_dma_pkg::nj_dma_row_t                row_i,
    // source beats from the AXI read engine
    input  logic                                   axi_valid_i,
    output logic                                   axi_ready_o,
    input  logic           [         DataWidth-1:0] axi_data_i,
    // source beats from the TCDM lanes
    input  logic                                   tcdm_valid_i,
    output logic                                   tcdm_ready_o,
    input  logic           [         DataWidth-1:0] tcdm_data_i,
    // destination beats
    output logic                                   out_valid_o,
    input  logic                                   out_ready_i,
    output logic                                   out_end_o,
    output logic                                   out_to_tcdm_o,
    output nj_dma_pkg::nj_dma_seq_t                out_seq_o,
    output logic           [                 31:0] out_addr_o,
    output logic           [         DataWidth-1:0] out_data_o,
    output logic           [       DataWidth/8-1:0] out_strb_o
);

  import nj_dma_pkg::*;

  localparam int unsigned Bytes = DataWidth / 8;
  localparam int unsigned OffWidth = $clog2(Bytes);
  localparam int unsigned ShiftWidth = OffWidth + 1;  // o in [0, Bytes]
  localparam int unsigned S1Width = DataWidth + 64;

  if ((DataWidth < 64) || ((DataWidth & (DataWidth - 1)) != 0)) begin : gen_width_check
    $error("nj_dma_realign: DataWidth must be a power of two of at least 64");
  end

  typedef struct packed {
    logic end_xfer;
    nj_dma_seq_t seq;
    logic to_tcdm;
    logic [31:0] dst_beat;  // beat-aligned destination address of the first beat
    logic [31:0] ns;
    logic [31:0] nd;
    logic lead;  // take one source beat before the first output
    logic [ShiftWidth-1:0] shift;  // o
    logic [Bytes-1:0] first_strb;
    logic [Bytes-1:0] last_strb;
  } prep_t;

  // ---------------------------------------------------------------------------------------
  // P: row preparation
  // ---------------------------------------------------------------------------------------
  logic p_valid_q;
  prep_t p_q;
  prep_t p_d;
  logic p_take;  // C takes the prepared row
  logic p_load;

  always_comb begin : proc_prep
    logic [OffWidth-1:0] a;
    logic [OffWidth-1:0] d;
    logic [OffWidth-1:0] e;
    logic [32:0] src_span;
    logic [32:0] dst_span;
    a = row_i.src[OffWidth-1:0];
    d = row_i.dst[OffWidth-1:0];
    e = d + row_i.len[OffWidth-1:0] - 1'b1;  // offset of the row's last destination byte
    src_span = 33'(row_i.len) + 33'(a) + 33'(Bytes - 1);
    dst_span = 33'(row_i.len) + 33'(d) + 33'(Bytes - 1);
    p_d.end_xfer = row_i.end_xfer;
    p_d.seq = row_i.seq;
    p_d.to_tcdm = row_i.to_tcdm;
    p_d.dst_beat = {row_i.dst[31:OffWidth], {OffWidth{1'b0}}};
    p_d.ns = 32'(src_span >> OffWidth);
    p_d.nd = 32'(dst_span >> OffWidth);
    p_d.lead = (d < a);
    p_d.shift = (d < a) ? ShiftWidth'(a - d) : ShiftWidth'(Bytes) - ShiftWidth'(d - a);
    for (int unsigned j = 0; j < Bytes; j++) begin
      p_d.first_strb[j] = (OffWidth'(j) >= d);
      p_d.last_strb[j]  = (OffWidth'(j) <= e);
    end
  end

  // ---------------------------------------------------------------------------------------
  // C: control, window register
  // ---------------------------------------------------------------------------------------
  logic c_valid_q;
  prep_t c_q;
  logic [31:0] src_left_q;
  logic [31:0] dst_left_q;
  logic lead_q;
  logic first_q;
  logic [31:0] dst_addr_q;
  logic [DataWidth-1:0] prev_q;
  logic in_valid;
  logic [DataWidth-1:0] in_data;
  logic want_src;  // C takes a source beat this cycle if one is there
  logic consume;
  logic emit;
  logic emit_end;
  logic row_done;
  logic c_load;

  logic s1_valid_q;
  logic s1_free;
  logic s2_free;

  assign in_valid = c_q.to_tcdm ? axi_valid_i : tcdm_valid_i;
  assign in_data = c_q.to_tcdm ? axi_data_i : tcdm_data_i;

  always_comb begin : proc_ctrl
    want_src = 1'b0;
    emit = 1'b0;
    emit_end = 1'b0;
    if (c_valid_q) begin
      if (c_q.end_xfer) begin
        emit_end = s1_free;
      end else if (lead_q) begin
        want_src = 1'b1;
      end else if (src_left_q != '0) begin
        want_src = s1_free;
        emit = s1_free && in_valid;
      end else begin
        emit = s1_free;
      end
    end
    consume = want_src && in_valid;
    row_done = emit_end || (emit && (dst_left_q == 32'd1));
  end

  assign axi_ready_o = want_src && c_q.to_tcdm;
  assign tcdm_ready_o = want_src && !c_q.to_tcdm;
  assign c_load = !c_valid_q || row_done;
  assign p_take = c_load && p_valid_q;
  assign p_load = row_valid_i && (!p_valid_q || p_take);
  assign row_ready_o = !p_valid_q || p_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_pc_ctrl
    if (!rst_ni) begin
      p_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
      lead_q <= 1'b0;
      first_q <= 1'b0;
      src_left_q <= '0;
      dst_left_q <= '0;
    end else begin
      if (p_load) begin
        p_valid_q <= 1'b1;
      end else if (p_take) begin
        p_valid_q <= 1'b0;
      end
      if (c_load) begin
        c_valid_q <= p_valid_q;
      end
      if (p_take) begin
        lead_q <= p_q.lead && !p_q.end_xfer;
        first_q <= 1'b1;
        src_left_q <= p_q.ns;
        dst_left_q <= p_q.nd;
      end else begin
        if (consume) begin
          src_left_q <= src_left_q - 1'b1;
          lead_q <= 1'b0;
        end
        if (emit) begin
          dst_left_q <= dst_left_q - 1'b1;
          first_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_pc_data
    if (p_load) begin
      p_q <= p_d;
    end
    if (p_take) begin
      c_q <= p_q;
      dst_addr_q <= p_q.dst_beat;
    end else if (emit) begin
      dst_addr_q <= dst_addr_q + 32'(Bytes);
    end
    if (consume) begin
      prev_q <= in_data;
    end
  end

  // C output register: the window and the beat's attributes.
  logic [2*DataWidth-1:0] s1_win_q;
  logic [ShiftWidth-1:0] s1_shift_q;
  logic [Bytes-1:0] s1_strb_q;
  logic [31:0] s1_addr_q;
  logic s1_end_q;
  nj_dma_seq_t s1_seq_q;
  logic s1_to_tcdm_q;
  logic s1_load;

  assign s1_load = emit || emit_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_s1_valid
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (s1_load) begin
      s1_valid_q <= 1'b1;
    end else if (s2_free) begin
      s1_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin : proc_s1_data
    if (s1_load) begin
      // In a flush (no source beat left) the upper half is not used by any strobed byte.
      s1_win_q <= {in_data, prev_q};
      s1_shift_q <= c_q.shift;
      s1_strb_q <= (first_q ? c_q.first_strb : '1) &
                   ((dst_left_q == 32'd1) ? c_q.last_strb : '1);
      s1_addr_q <= dst_addr_q;
      s1_end_q <= emit_end;
      s1_seq_q <= c_q.seq;
      s1_to_tcdm_q <= c_q.to_tcdm;
    end
  end

  assign s1_free = !s1_valid_q || s2_free;

  // ---------------------------------------------------------------------------------------
  // S1: word shift; S2: byte shift into the output register
  // ---------------------------------------------------------------------------------------
  logic s2_valid_q;
  logic [S1Width-1:0] s2_word_q;
  logic [2:0] s2_byte_shift_q;
  logic [Bytes-1:0] s2_strb_q;
  logic [31:0] s2_addr_q;
  logic s2_end_q;
  nj_dma_seq_t s2_seq_q;
  logic s2_to_tcdm_q;
  logic s2_load;
  logic out_valid_q;
  logic out_load;
  logic [S1Width-1:0] word_shifted;

  assign word_shifted = S1Width'(s1_win_q >> (64 * s1_shift_q[ShiftWidth-1:3]));
  assign s2_load = s1_valid_q && s2_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_s2_valid
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (s2_load) begin
      s2_valid_q <= 1'b1;
    end else if (out_load) begin
      s2_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin : proc_s2_data
    if (s2_load) begin
      s2_word_q <= word_shifted;
      s2_byte_shift_q <= s1_shift_q[2:0];
      s2_strb_q <= s1_strb_q;
      s2_addr_q <= s1_addr_q;
      s2_end_q <= s1_end_q;
      s2_seq_q <= s1_seq_q;
      s2_to_tcdm_q <= s1_to_tcdm_q;
    end
  end

  // The output register holds the byte-shifted beat.
  logic [DataWidth-1:0] out_data_q;
  logic [Bytes-1:0] out_strb_q;
  logic [31:0] out_addr_q;
  logic out_end_q;
  nj_dma_seq_t out_seq_q;
  logic out_to_tcdm_q;

  assign out_load = s2_valid_q && (!out_valid_q || out_ready_i);
  assign s2_free = !s2_valid_q || out_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_out_valid
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= 1'b1;
    end else if (out_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin : proc_out_data
    if (out_load) begin
      out_data_q <= DataWidth'(s2_word_q >> (8 * s2_byte_shift_q));
      out_strb_q <= s2_strb_q;
      out_addr_q <= s2_addr_q;
      out_end_q <= s2_end_q;
      out_seq_q <= s2_seq_q;
      out_to_tcdm_q <= s2_to_tcdm_q;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_end_o = out_end_q;
  assign out_to_tcdm_o = out_to_tcdm_q;
  assign out_seq_o = out_seq_q;
  assign out_addr_o = out_addr_q;
  assign out_data_o = out_data_q;
  assign out_strb_o = out_strb_q;

  // C uses its copy of the prepared row's attributes, not the fields already consumed.
  logic unused_c;
  assign unused_c = ^{c_q.dst_beat, c_q.ns, c_q.nd, c_q.lead};

endmodule
