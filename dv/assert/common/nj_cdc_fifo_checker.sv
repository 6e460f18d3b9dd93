// nj_cdc_fifo_checker: concurrent assertions for nj_cdc_fifo, attached by bind.
//
// Each pointer moves by at most one gray step per cycle of its own clock (one bit
// changes), no push while full, and the destination keeps its head element stable while
// it waits. The push and pop equal the handshakes at the ports. The flags, from the
// header: without PortFlags src_ready_o is the not-full compare of the write pointer
// against the synchronized read pointer and dst_valid_o the not-empty compare of the read
// pointer against the synchronized write pointer, both of this cycle; with PortFlags each
// is the same compare of this cycle's own pointer against the synchronized pointer of the
// previous cycle (a flop loaded with the next pointer's compare), so a stale synchronized
// pointer only delays a flag. The data at the port equals the storage entry at the read
// pointer while valid (the head register of DstHeadReg). Each side's properties hold while
// both sides are out of reset: a side in reset alone shows its pointers at 0 to the other,
// whose outputs mean nothing until it is reset too (the cluster's reset sequence resets
// the two sides of a bridge one after the other, with the outputs of the later one
// blocked).
module nj_cdc_fifo_checker #(
    parameter type data_t = logic,
    parameter int unsigned AddrWidth = 3,
    parameter bit PortFlags = 1'b0
) (
    input logic                 src_clk_i,
    input logic                 src_rst_ni,
    input logic                 src_valid_i,
    input logic                 src_ready_o,
    input logic [AddrWidth:0]   src_wr_gray_q,
    input logic                 src_push,
    input logic [AddrWidth:0]   src_rd_gray_sync,
    input logic                 dst_clk_i,
    input logic                 dst_rst_ni,
    input logic                 dst_valid_o,
    input logic                 dst_ready_i,
    input data_t                dst_data_o,
    input logic [AddrWidth:0]   dst_rd_gray_q,
    input logic                 dst_pop,
    input logic [AddrWidth:0]   dst_wr_gray_sync,
    input data_t                dst_mem_head
);

  // Reset seen: the properties hold once the checker has seen its reset asserted. A reset
  // net that starts low has no falling edge, so the flops it resets (and this checker's
  // own state) keep random initial values up to the first clock edge, where a reset net
  // driven by a synchronizer flop may still show its random initial high value. A reset
  // never seen asserted while its clock runs fails the rst_seen assertion (never disabled).
  logic src_rst_seen_q;
  initial src_rst_seen_q = 1'b0;
  always @(posedge src_clk_i or negedge src_rst_ni) begin : proc_src_rst_seen
    if (!src_rst_ni) src_rst_seen_q <= 1'b1;
  end
  a_src_rst_seen :
  assert property (@(posedge src_clk_i) disable iff (1'b0)
      src_rst_ni && !src_rst_seen_q |=> !src_rst_ni || src_rst_seen_q)
  else $error("nj_cdc_fifo_checker: src_rst_ni high at two clock edges and never asserted");

  logic dst_rst_seen_q;
  initial dst_rst_seen_q = 1'b0;
  always @(posedge dst_clk_i or negedge dst_rst_ni) begin : proc_dst_rst_seen
    if (!dst_rst_ni) dst_rst_seen_q <= 1'b1;
  end
  a_dst_rst_seen :
  assert property (@(posedge dst_clk_i) disable iff (1'b0)
      dst_rst_ni && !dst_rst_seen_q |=> !dst_rst_ni || dst_rst_seen_q)
  else $error("nj_cdc_fifo_checker: dst_rst_ni high at two clock edges and never asserted");

  // Both sides out of reset.
  logic both_run;
  assign both_run = src_rst_ni && dst_rst_ni;

  a_src_push :
  assert property (@(posedge src_clk_i) disable iff (!both_run || !src_rst_seen_q)
    src_push == (src_valid_i && src_ready_o))
  else $error("nj_cdc_fifo: push differs from the source handshake");

  a_dst_pop :
  assert property (@(posedge dst_clk_i) disable iff (!both_run || !dst_rst_seen_q)
    dst_pop == (dst_valid_o && dst_ready_i))
  else $error("nj_cdc_fifo: pop differs from the destination handshake");

  // The synchronized pointers of the previous cycle, reset as the synchronizers are.
  logic [AddrWidth:0] src_rd_sync_prev_q;
  logic [AddrWidth:0] dst_wr_sync_prev_q;

  always @(posedge src_clk_i or negedge src_rst_ni) begin : proc_src_sync_prev
    if (!src_rst_ni) src_rd_sync_prev_q <= '0;
    else src_rd_sync_prev_q <= src_rd_gray_sync;
  end

  always @(posedge dst_clk_i or negedge dst_rst_ni) begin : proc_dst_sync_prev
    if (!dst_rst_ni) dst_wr_sync_prev_q <= '0;
    else dst_wr_sync_prev_q <= dst_wr_gray_sync;
  end

  // Full: the write pointer one lap ahead of the read pointer (gray: the two top bits
  // inverted, the rest equal).
  function automatic logic gray_full(logic [AddrWidth:0] wr_gray, logic [AddrWidth:0] rd_gray);
    return wr_gray == (rd_gray ^ {2'b11, {(AddrWidth - 1) {1'b0}}});
  endfunction

  logic [AddrWidth:0] src_rd_flag_ptr;
  logic [AddrWidth:0] dst_wr_flag_ptr;
  logic               src_ready_exp;
  logic               dst_valid_exp;

  assign src_rd_flag_ptr = PortFlags ? src_rd_sync_prev_q : src_rd_gray_sync;
  assign dst_wr_flag_ptr = PortFlags ? dst_wr_sync_prev_q : dst_wr_gray_sync;
  assign src_ready_exp = !gray_full(src_wr_gray_q, src_rd_flag_ptr);
  assign dst_valid_exp = (dst_rd_gray_q != dst_wr_flag_ptr);

  a_src_ready :
  assert property (@(posedge src_clk_i) disable iff (!both_run || !src_rst_seen_q)
      src_ready_o == src_ready_exp)
  else $error("nj_cdc_fifo: src_ready_o differs from the not-full compare");

  a_dst_valid :
  assert property (@(posedge dst_clk_i) disable iff (!both_run || !dst_rst_seen_q)
      dst_valid_o == dst_valid_exp)
  else $error("nj_cdc_fifo: dst_valid_o differs from the not-empty compare");

  a_dst_head :
  assert property (@(posedge dst_clk_i) disable iff (!both_run || !dst_rst_seen_q)
    dst_valid_o |-> (dst_data_o == dst_mem_head))
  else $error("nj_cdc_fifo: head data differs from the storage entry at the read pointer");

  a_src_gray_step :
  assert property (@(posedge src_clk_i) disable iff (!both_run || !src_rst_seen_q) $onehot0(
      src_wr_gray_q ^ $past(src_wr_gray_q)
  ))
  else $error("nj_cdc_fifo: write pointer changed more than one gray bit");

  a_dst_gray_step :
  assert property (@(posedge dst_clk_i) disable iff (!both_run || !dst_rst_seen_q) $onehot0(
      dst_rd_gray_q ^ $past(dst_rd_gray_q)
  ))
  else $error("nj_cdc_fifo: read pointer changed more than one gray bit");

  a_dst_hold :
  assert property (@(posedge dst_clk_i) disable iff (!both_run || !dst_rst_seen_q)
    dst_valid_o && !dst_ready_i |=> dst_valid_o && $stable(
      dst_data_o
  ))
  else $error("nj_cdc_fifo: head element changed while waiting");

  a_src_full_hold :
  assert property (@(posedge src_clk_i) disable iff (!both_run || !src_rst_seen_q)
      !src_ready_o |=> $stable(
      src_wr_gray_q
  ))
  else $error("nj_cdc_fifo: write pointer moved while full");

  c_src_full :
  cover property (@(posedge src_clk_i) disable iff (!both_run || !src_rst_seen_q)
      src_valid_i && !src_ready_o);

endmodule
