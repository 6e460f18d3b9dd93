// nj_axi_burst_gen: AXI4 burst address generator for a 64-bit data bus.
//
// Takes one AW or AR (ax_*) and presents its len + 1 beats (beat_*), one per cycle while
// beat_ready_i is high: 64-bit word address, byte-lane mask inside the word, last and ID.
// INCR: beat 0 at the start address, later beats at the size-aligned address plus n times
// the beat size (the low 12 bits count; AXI4 bursts do not cross 4 KiB). FIXED: every beat
// at the start address. WRAP (2, 4, 8 or 16 beats): the address wraps inside the block of
// len + 1 beats; a WRAP of another length behaves as INCR. size above 3 is taken as 3.
// The next burst loads in the cycle the last beat is taken, so bursts follow without gap.
// Latency: an accepted burst presents its first beat in the next cycle. beat_*_o leave
// registers apart from the lane mask, decoded from the registered address and size.
// Handshakes: ax valid/ready (ax_ready_o depends on beat_ready_i), beat valid/ready.
module nj_axi_burst_gen #(
    parameter int unsigned AddrWidth = 19
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // burst input (AW or AR)
    input  logic                          ax_valid_i,
    output logic                          ax_ready_o,
    input  logic [nj_pkg::AxiIdWidth-1:0] ax_id_i,
    input  logic [         AddrWidth-1:0] ax_addr_i,
    input  logic [                   7:0] ax_len_i,
    input  logic [                   2:0] ax_size_i,
    input  nj_pkg::nj_axi_burst_e         ax_burst_i,
    // beat output
    output logic                          beat_valid_o,
    input  logic                          beat_ready_i,
    output logic [         AddrWidth-4:0] beat_word_o,
    output logic [                   7:0] beat_lanes_o,
    output logic                          beat_last_o,
    output logic [nj_pkg::AxiIdWidth-1:0] beat_id_o
);

  import nj_pkg::*;

  localparam int unsigned PageBits = 12;

  // Offset bits inside one beat of 2^size bytes.
  function automatic logic [2:0] size_mask(logic [1:0] size);
    case (size)
      2'd0: return 3'b000;
      2'd1: return 3'b001;
      2'd2: return 3'b011;
      default: return 3'b111;
    endcase
  endfunction

  if (AddrWidth < PageBits) begin : gen_addr_width_check
    $error("nj_axi_burst_gen: AddrWidth must be at least 12");
  end

  logic                  active_q;
  logic                  active_d;
  logic                  last_q;
  logic                  last_d;
  logic [           7:0] left_q;
  logic [           7:0] left_d;
  logic [ AddrWidth-1:0] addr_q;
  logic [ AddrWidth-1:0] addr_next;
  logic [           1:0] size_q;
  logic [  PageBits-1:0] wmask_q;
  logic [AxiIdWidth-1:0] id_q;
  logic                  load;
  logic                  advance;

  // ---------------------------------------------------------------------------------------
  // Burst decode at load: beat size and the mask of address bits that count
  // ---------------------------------------------------------------------------------------
  logic [         1:0] ax_size;
  logic [PageBits-1:0] ax_size_mask;
  logic                ax_wrap_legal;
  logic [PageBits-1:0] ax_wmask;

  assign ax_size = (ax_size_i > 3'd3) ? 2'd3 : ax_size_i[1:0];
  assign ax_size_mask = {{(PageBits - 3) {1'b0}}, size_mask(ax_size)};
  assign ax_wrap_legal = (ax_len_i == 8'd1) || (ax_len_i == 8'd3) || (ax_len_i == 8'd7) ||
                         (ax_len_i == 8'd15);

  // WRAP with len + 1 a power of two: the block mask is (len << size) | (beat size - 1).
  always_comb begin : proc_wmask
    ax_wmask = {PageBits{1'b1}};
    if (ax_burst_i == AxiBurstFixed) begin
      ax_wmask = '0;
    end else if ((ax_burst_i == AxiBurstWrap) && ax_wrap_legal) begin
      ax_wmask = (PageBits'(ax_len_i[3:0]) << ax_size) | ax_size_mask;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Next beat address: align to the beat size, add it, keep the bits outside the mask
  // ---------------------------------------------------------------------------------------
  logic [PageBits-1:0] beat_size_bytes;
  logic [PageBits-1:0] addr_aligned;
  logic [PageBits-1:0] addr_sum;

  assign beat_size_bytes = {{(PageBits - 4) {1'b0}}, 4'd1 << size_q};
  assign addr_aligned = addr_q[PageBits-1:0] & ~{{(PageBits - 3) {1'b0}}, size_mask(size_q)};
  assign addr_sum = addr_aligned + beat_size_bytes;

  always_comb begin : proc_addr_next
    addr_next = addr_q;
    addr_next[PageBits-1:0] = (addr_q[PageBits-1:0] & ~wmask_q) | (addr_sum & wmask_q);
  end

  // ---------------------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------------------
  assign ax_ready_o = !active_q || (beat_ready_i && last_q);
  assign load = ax_valid_i && ax_ready_o;
  assign advance = active_q && beat_ready_i && !last_q;

  always_comb begin : proc_ctrl_next
    active_d = active_q;
    last_d   = last_q;
    left_d   = left_q;
    if (load) begin
      active_d = 1'b1;
      last_d   = (ax_len_i == 8'd0);
      left_d   = ax_len_i;
    end else if (advance) begin
      last_d = (left_q == 8'd1);
      left_d = left_q - 8'd1;
    end else if (active_q && beat_ready_i) begin
      active_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ctrl_regs
    if (!rst_ni) begin
      active_q <= 1'b0;
      last_q   <= 1'b0;
      left_q   <= '0;
    end else begin
      active_q <= active_d;
      last_q   <= last_d;
      left_q   <= left_d;
    end
  end

  always_ff @(posedge clk_i) begin : proc_burst_regs
    if (load) begin
      addr_q  <= ax_addr_i;
      size_q  <= ax_size;
      wmask_q <= ax_wmask;
      id_q    <= ax_id_i;
    end else if (advance) begin
      addr_q <= addr_next;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Beat output: lanes from the beat address to the end of its size-aligned container
  // ---------------------------------------------------------------------------------------
  logic [2:0] lane_base;
  logic [7:0] lanes_beat;
  logic [7:0] lanes_container;
  logic [7:0] lanes_from_addr;

  always_comb begin : proc_lanes_beat
    case (size_q)
      2'd0: lanes_beat = 8'b0000_0001;
      2'd1: lanes_beat = 8'b0000_0011;
      2'd2: lanes_beat = 8'b0000_1111;
      default: lanes_beat = 8'b1111_1111;
    endcase
  end

  assign lane_base = addr_q[2:0] & ~size_mask(size_q);
  assign lanes_container = lanes_beat << lane_base;
  assign lanes_from_addr = 8'hff << addr_q[2:0];

  assign beat_valid_o = active_q;
  assign beat_word_o = addr_q[AddrWidth-1:3];
  assign beat_lanes_o = lanes_container & lanes_from_addr;
  assign beat_last_o = last_q;
  assign beat_id_o = id_q;

endmodule
