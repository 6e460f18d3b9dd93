// nj_cdc_fifo: asynchronous FIFO between two clock domains with gray-coded pointers.
//
// Depth (a power of two, at least 4) entries of data_t in flops written by the source
// domain and read by the destination domain. Each pointer crosses in gray code through a
// two-flop synchronizer per bit (nj_tech_sync), so at most one bit changes per source
// cycle. src_ready_o falls when the synchronized read pointer shows the FIFO full;
// dst_valid_o rises two to three destination cycles after a push. Both sides are
// valid/ready. The storage is read combinationally from the read pointer: an entry is
// stable from its write until the write pointer that exposes it has been synchronized.
// Constraint (SDC): the gray pointer paths are set_max_delay -datapath_only of one
// destination clock period with a bus skew below one period; the storage-to-dst_data_o
// path (or to the head register) likewise. For ports of a layout block: PortFlags makes
// src_ready_o and dst_valid_o flops (the FIFO pushes and pops with them), each loaded with
// the compare of the next cycle's own pointer against the synchronized pointer of this
// cycle, so a freed entry shows at src_ready_o, and a pushed one at dst_valid_o, one cycle
// later than without (dst_valid_o three to four destination cycles after a push); a stale
// synchronized pointer only hides entries or space, never shows them early. DstHeadReg
// gives dst_data_o a head register loaded with the entry at the next read position, the
// same values in the same cycles as the storage read while dst_valid_o is high.
module nj_cdc_fifo #(
    parameter type data_t = logic,
    parameter int unsigned Depth = 8,
    parameter bit PortFlags = 1'b0,
    parameter bit DstHeadReg = 1'b0,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    // source domain
    input  logic  src_clk_i,
    input  logic  src_rst_ni,
    input  logic  src_valid_i,
    output logic  src_ready_o,
    input  data_t src_data_i,
    // destination domain
    input  logic  dst_clk_i,
    input  logic  dst_rst_ni,
    output logic  dst_valid_o,
    input  logic  dst_ready_i,
    output data_t dst_data_o
);

  if ((Depth < 4) || ((Depth & (Depth - 1)) != 0)) begin : gen_depth_check
    $error("nj_cdc_fifo: Depth must be a power of two of at least 4");
  end

  typedef logic [AddrWidth:0] ptr_t;

  data_t mem_q [Depth];

  ptr_t  src_wr_bin_q;
  ptr_t  src_wr_bin_d;
  ptr_t  src_wr_gray_q;
  ptr_t  src_rd_gray_sync;
  ptr_t  dst_rd_bin_q;
  ptr_t  dst_rd_bin_d;
  ptr_t  dst_rd_gray_q;
  ptr_t  dst_wr_gray_sync;
  logic  src_push;
  logic  dst_pop;

  function automatic ptr_t bin_to_gray(ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Source domain: write pointer, storage, full flag
  // ---------------------------------------------------------------------------------------
  // Full when the write pointer is one lap ahead: the two top gray bits differ, the rest
  // are equal.
  function automatic logic is_full(ptr_t wr_gray, ptr_t rd_gray);
    return wr_gray == {~rd_gray[AddrWidth:AddrWidth-1], rd_gray[AddrWidth-2:0]};
  endfunction

  assign src_wr_bin_d = src_wr_bin_q + 1'b1;

  // With PortFlags the ready is a flop of its own: the compare of the write pointer after
  // this cycle's push against this cycle's synchronized read pointer.
  if (PortFlags) begin : gen_src_ready_reg
    logic src_ready_q;
    ptr_t src_wr_bin_next;

    assign src_wr_bin_next = src_push ? src_wr_bin_d : src_wr_bin_q;

    always_ff @(posedge src_clk_i or negedge src_rst_ni) begin : proc_src_ready_reg
      if (!src_rst_ni) begin
        src_ready_q <= 1'b1;
      end else begin
        src_ready_q <= !is_full(bin_to_gray(src_wr_bin_next), src_rd_gray_sync);
      end
    end

    assign src_ready_o = src_ready_q;
  end else begin : gen_src_ready_comb
    assign src_ready_o = !is_full(src_wr_gray_q, src_rd_gray_sync);
  end

  assign src_push = src_valid_i && src_ready_o;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin : proc_src_ptr
    if (!src_rst_ni) begin
      src_wr_bin_q  <= '0;
      src_wr_gray_q <= '0;
    end else if (src_push) begin
      src_wr_bin_q  <= src_wr_bin_d;
      src_wr_gray_q <= bin_to_gray(src_wr_bin_d);
    end
  end

  always_ff @(posedge src_clk_i) begin : proc_mem
    if (src_push) begin
      mem_q[src_wr_bin_q[AddrWidth-1:0]] <= src_data_i;
    end
  end

  for (genvar b = 0; b <= AddrWidth; b++) begin : gen_rd_ptr_sync
    nj_tech_sync #(
        .Stages    (2),
        .ResetValue(1'b0)
    ) u_sync (
        .clk_i (src_clk_i),
        .rst_ni(src_rst_ni),
        .d_i   (dst_rd_gray_q[b]),
        .q_o   (src_rd_gray_sync[b])
    );
  end

  // ---------------------------------------------------------------------------------------
  // Destination domain: read pointer, empty flag
  // ---------------------------------------------------------------------------------------
  assign dst_rd_bin_d = dst_rd_bin_q + 1'b1;

  // With PortFlags the valid is a flop of its own: the compare of the read pointer after
  // this cycle's pop against this cycle's synchronized write pointer.
  if (PortFlags) begin : gen_dst_valid_reg
    logic dst_valid_q;
    ptr_t dst_rd_bin_next;

    assign dst_rd_bin_next = dst_pop ? dst_rd_bin_d : dst_rd_bin_q;

    always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin : proc_dst_valid_reg
      if (!dst_rst_ni) begin
        dst_valid_q <= 1'b0;
      end else begin
        dst_valid_q <= (bin_to_gray(dst_rd_bin_next) != dst_wr_gray_sync);
      end
    end

    assign dst_valid_o = dst_valid_q;
  end else begin : gen_dst_valid_comb
    assign dst_valid_o = (dst_rd_gray_q != dst_wr_gray_sync);
  end

  assign dst_pop = dst_valid_o && dst_ready_i;

  // Head register: loaded while dst_valid_o is low or on a pop, with the entry at the next
  // read position.
  // An entry becomes visible (the synchronized write pointer passes it) at least one
  // destination cycle after its write, so the register holds the entry from the cycle
  // dst_valid_o shows it; the storage-to-register path has the crossing bound above.
  if (DstHeadReg) begin : gen_head_reg
    data_t dst_head_q;
    logic  [AddrWidth-1:0] dst_rd_idx_next;
    logic  dst_head_load;

    assign dst_rd_idx_next = dst_pop ? dst_rd_bin_d[AddrWidth-1:0] : dst_rd_bin_q[AddrWidth-1:0];
    assign dst_head_load = !dst_valid_o || dst_pop;

    always_ff @(posedge dst_clk_i) begin : proc_head_reg
      if (dst_head_load) begin
        dst_head_q <= mem_q[dst_rd_idx_next];
      end
    end

    assign dst_data_o = dst_head_q;
  end else begin : gen_head_mem
    assign dst_data_o = mem_q[dst_rd_bin_q[AddrWidth-1:0]];
  end

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin : proc_dst_ptr
    if (!dst_rst_ni) begin
      dst_rd_bin_q  <= '0;
      dst_rd_gray_q <= '0;
    end else if (dst_pop) begin
      dst_rd_bin_q  <= dst_rd_bin_d;
      dst_rd_gray_q <= bin_to_gray(dst_rd_bin_d);
    end
  end

  for (genvar b = 0; b <= AddrWidth; b++) begin : gen_wr_ptr_sync
    nj_tech_sync #(
        .Stages    (2),
        .ResetValue(1'b0)
    ) u_sync (
        .clk_i (dst_clk_i),
        .rst_ni(dst_rst_ni),
        .d_i   (src_wr_gray_q[b]),
        .q_o   (dst_wr_gray_sync[b])
    );
  end

endmodule
