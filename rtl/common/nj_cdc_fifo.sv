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
// path (or to the head register) likewise. For ports of a layout block: PortFlags gives
// src_ready_o and dst_valid_o gray comparators of their own (no other load; push and pop
// compare the binary pointers' gray form); DstHeadReg gives dst_data_o a head register
// loaded with the entry at the next read position, the same values in the same cycles as
// the storage read while dst_valid_o is high.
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
  logic  src_full;
  logic  src_push;
  logic  dst_empty;
  logic  dst_pop;

  function automatic ptr_t bin_to_gray(ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Source domain: write pointer, storage, full flag
  // ---------------------------------------------------------------------------------------
  // Full when the write pointer is one lap ahead: the two top gray bits differ, the rest
  // are equal.
  ptr_t src_wr_gray_port;

  assign src_full = (src_wr_gray_port == {~src_rd_gray_sync[AddrWidth:AddrWidth-1],
                                          src_rd_gray_sync[AddrWidth-2:0]});
  assign src_ready_o = !src_full;
  assign src_wr_bin_d = src_wr_bin_q + 1'b1;

  // With PortFlags the push takes the same flag from a separate compare against the gray
  // form of the binary write pointer, so that src_ready_o drives only the port and each
  // synchronized bit two XORs. The gray MSB equals the binary MSB (synthesis shares one flop
  // for both), so the port's compare takes it from an inverted copy of its own.
  if (PortFlags) begin : gen_src_full_bin
    logic src_full_bin;
    logic src_wr_msb_n_q;

    always_ff @(posedge src_clk_i or negedge src_rst_ni) begin : proc_src_msb_reg
      if (!src_rst_ni) begin
        src_wr_msb_n_q <= 1'b1;
      end else if (src_push) begin
        src_wr_msb_n_q <= !src_wr_bin_d[AddrWidth];
      end
    end

    assign src_wr_gray_port = {!src_wr_msb_n_q, src_wr_gray_q[AddrWidth-1:0]};
    assign src_full_bin = (bin_to_gray(src_wr_bin_q) ==
                           {~src_rd_gray_sync[AddrWidth:AddrWidth-1],
                            src_rd_gray_sync[AddrWidth-2:0]});
    assign src_push = src_valid_i && !src_full_bin;
  end else begin : gen_src_full_gray
    assign src_wr_gray_port = src_wr_gray_q;
    assign src_push = src_valid_i && !src_full;
  end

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
  ptr_t dst_rd_gray_port;

  assign dst_empty = (dst_rd_gray_port == dst_wr_gray_sync);
  assign dst_valid_o = !dst_empty;
  assign dst_rd_bin_d = dst_rd_bin_q + 1'b1;

  // With PortFlags the pop takes the same flag from a separate compare against the gray
  // form of the binary read pointer, so that dst_valid_o drives only the port; the gray MSB
  // as on the source side.
  logic dst_empty_local;

  if (PortFlags) begin : gen_dst_empty_bin
    logic dst_rd_msb_n_q;

    always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin : proc_dst_msb_reg
      if (!dst_rst_ni) begin
        dst_rd_msb_n_q <= 1'b1;
      end else if (dst_pop) begin
        dst_rd_msb_n_q <= !dst_rd_bin_d[AddrWidth];
      end
    end

    assign dst_rd_gray_port = {!dst_rd_msb_n_q, dst_rd_gray_q[AddrWidth-1:0]};
    assign dst_empty_local = (bin_to_gray(dst_rd_bin_q) == dst_wr_gray_sync);
  end else begin : gen_dst_empty_gray
    assign dst_rd_gray_port = dst_rd_gray_q;
    assign dst_empty_local = dst_empty;
  end

  assign dst_pop = !dst_empty_local && dst_ready_i;

  // Head register: loaded when empty or on a pop with the entry at the next read position.
  // An entry becomes visible (the synchronized write pointer passes it) at least one
  // destination cycle after its write, so the register holds the entry from the cycle
  // dst_valid_o shows it; the storage-to-register path has the crossing bound above.
  if (DstHeadReg) begin : gen_head_reg
    data_t dst_head_q;
    logic  [AddrWidth-1:0] dst_rd_idx_next;
    logic  dst_head_load;

    assign dst_rd_idx_next = dst_pop ? dst_rd_bin_d[AddrWidth-1:0] : dst_rd_bin_q[AddrWidth-1:0];
    assign dst_head_load = dst_empty_local || dst_pop;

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
