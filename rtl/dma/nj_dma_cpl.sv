// nj_dma_cpl: completion in launch order, the kill table and failure causes.
//
// The completion-order FIFO holds every started transfer's sequence number, set and
// direction. Its head completes when its destination side reports done: the write engine's
// B tracker for TCDM-to-AXI, the TCDM lanes for AXI-to-TCDM (each side completes its own
// transfers in order; counters hold reports that arrive before their transfer is at the
// head). The kill table (one bit and the first cause per tag, tag = sequence number mod
// 16) is set by the back end's failure reports and by a software abort of a queued or
// running ID, and cleared when the launch unit allocates the tag. Every back-end stage that
// would start a burst or a TCDM access looks up its transfer's bit.
// Latency: done_valid_o one cycle after the destination side's report.
// Handshakes: the FIFO push is valid/ready (never full: at most QueueDepth transfers are in
// flight); reports, alloc and abort are one-cycle pulses.
module nj_dma_cpl #(
    parameter int unsigned QueueDepth = 8,
    parameter int unsigned NumErr     = 3
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // started transfers, in order
    input  logic                                      start_valid_i,
    output logic                                      start_ready_o,
    input  nj_dma_pkg::nj_dma_cpl_t                   start_i,
    // destination sides done, in order per side
    input  logic                                      axi_done_i,
    input  logic                                      tcdm_done_i,
    // failure reports of the back end
    input  nj_dma_pkg::nj_dma_err_t [NumErr-1:0]      err_i,
    // software abort and tag allocation at launch
    input  logic                                      abort_i,
    input  nj_dma_pkg::nj_dma_seq_t                   abort_seq_i,
    input  logic                                      alloc_i,
    input  nj_dma_pkg::nj_dma_seq_t                   alloc_seq_i,
    // kill table
    output logic        [nj_dma_pkg::NumTags-1:0]     kill_o,
    // completion
    output logic                                      done_valid_o,
    output nj_dma_pkg::nj_dma_seq_t                   done_seq_o,
    output nj_dma_pkg::nj_dma_set_t                   done_set_o,
    output logic                                      done_failed_o,
    output nj_dma_pkg::nj_dma_cause_e                 done_cause_o
);

  import nj_dma_pkg::*;

  localparam int unsigned CntWidth = $clog2(QueueDepth + 1) + 1;

  nj_dma_cpl_t head;
  logic head_valid;
  logic head_done;
  logic [CntWidth-1:0] axi_cnt_q;
  logic [CntWidth-1:0] tcdm_cnt_q;

  nj_fifo #(
      .data_t     (nj_dma_cpl_t),
      .Depth      (QueueDepth),
      .FallThrough(1'b0)
  ) u_order_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(start_valid_i),
      .push_ready_o(start_ready_o),
      .push_data_i (start_i),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_done),
      .pop_data_o  (head),
      .count_o     ()
  );

  assign head_done = head_valid && (head.to_tcdm ? (tcdm_cnt_q != '0) : (axi_cnt_q != '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_side_cnt
    if (!rst_ni) begin
      axi_cnt_q  <= '0;
      tcdm_cnt_q <= '0;
    end else begin
      if (axi_done_i && !(head_done && !head.to_tcdm)) begin
        axi_cnt_q <= axi_cnt_q + 1'b1;
      end else if (!axi_done_i && head_done && !head.to_tcdm) begin
        axi_cnt_q <= axi_cnt_q - 1'b1;
      end
      if (tcdm_done_i && !(head_done && head.to_tcdm)) begin
        tcdm_cnt_q <= tcdm_cnt_q + 1'b1;
      end else if (!tcdm_done_i && head_done && head.to_tcdm) begin
        tcdm_cnt_q <= tcdm_cnt_q - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Kill table
  // ---------------------------------------------------------------------------------------
  logic [NumTags-1:0] kill_q;
  logic [NumTags-1:0] pending_q;
  nj_dma_cause_e [NumTags-1:0] cause_q;
  nj_dma_seq_t [NumTags-1:0] seq_q;
  nj_dma_tag_t abort_tag;
  nj_dma_tag_t alloc_tag;
  nj_dma_tag_t head_tag;
  logic abort_hit;

  assign abort_tag = abort_seq_i[TagWidth-1:0];
  assign alloc_tag = alloc_seq_i[TagWidth-1:0];
  assign head_tag = head.seq[TagWidth-1:0];
  assign abort_hit = abort_i && pending_q[abort_tag] && (seq_q[abort_tag] == abort_seq_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_kill_table
    if (!rst_ni) begin
      kill_q    <= '0;
      pending_q <= '0;
      cause_q   <= '{default: CauseNone};
      seq_q     <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTags; t++) begin
        if (alloc_i && (alloc_tag == TagWidth'(t))) begin
          kill_q[t]    <= 1'b0;
          pending_q[t] <= 1'b1;
          cause_q[t]   <= CauseNone;
          seq_q[t]     <= alloc_seq_i;
        end else begin
          if (head_done && (head_tag == TagWidth'(t))) begin
            pending_q[t] <= 1'b0;
          end
          // The first cause recorded wins; later reports of the same transfer only kill.
          for (int unsigned e = NumErr; e > 0; e--) begin
            if (err_i[e-1].valid && (err_i[e-1].tag == TagWidth'(t))) begin
              kill_q[t] <= 1'b1;
              if (!kill_q[t]) begin
                cause_q[t] <= err_i[e-1].cause;
              end
            end
          end
          if (abort_hit && (abort_tag == TagWidth'(t)) && !kill_q[t]) begin
            kill_q[t]  <= 1'b1;
            cause_q[t] <= CauseAbort;
          end
        end
      end
    end
  end

  assign kill_o = kill_q;

  // ---------------------------------------------------------------------------------------
  // Completion register
  // ---------------------------------------------------------------------------------------
  logic done_valid_q;
  nj_dma_seq_t done_seq_q;
  nj_dma_set_t done_set_q;
  logic done_failed_q;
  nj_dma_cause_e done_cause_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_done_valid
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= head_done;
    end
  end

  always_ff @(posedge clk_i) begin : proc_done_data
    if (head_done) begin
      done_seq_q    <= head.seq;
      done_set_q    <= head.set;
      done_failed_q <= kill_q[head_tag];
      done_cause_q  <= cause_q[head_tag];
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_seq_o = done_seq_q;
  assign done_set_o = done_set_q;
  assign done_failed_o = done_failed_q;
  assign done_cause_o = done_cause_q;

endmodule
