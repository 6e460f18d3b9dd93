// nj_dma_launch: launch arbitration, descriptor checks and ID allocation.
//
// Requesters (harts, then the host) present LAUNCH reads with their set index. While fewer
// than QueueDepth transfers are in flight and launch_stop_i is low, one request is granted
// (round-robin) and served alone: the set's staging registers are copied, the extent of
// each side is computed ((REPS-1)*STRIDE per dimension as two 16x16 products, one dimension
// per cycle, then summed into the lowest and highest row offsets), and the checks of the
// DMA chapter choose a cause. A passing descriptor gets the next sequence number and is
// pushed into the queue; the requester receives the transfer ID or the error ID.
// Latency: grant in cycle G, response in G+12. Handshakes: requests are levels held until
// gnt_o (one cycle); rsp_valid_o is a one-cycle pulse to the granted requester; the queue
// push is valid/ready (always ready: the in-flight bound covers the queue). desc_valid_o is
// a register loaded in the check cycle (the port's copy of alloc_o, which feeds the
// bookkeeping); every other output is a register but gnt_o and rsp_valid_o's routing.
module nj_dma_launch #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    parameter int unsigned NumReq = 2,
    localparam int unsigned IdxWidth = (NumReq > 1) ? $clog2(NumReq) : 1
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    // launch requests
    input  logic                     [                NumReq-1:0] req_valid_i,
    input  nj_dma_pkg::nj_dma_set_t  [                NumReq-1:0] req_set_i,
    output logic                     [                NumReq-1:0] gnt_o,
    output logic                     [                NumReq-1:0] rsp_valid_o,
    output logic                     [                      31:0] rsp_data_o,
    // staging registers of every set
    input  nj_dma_pkg::nj_dma_stage_t [nj_dma_pkg::MaxSets-1:0] stage_i,
    // power controller hold
    input  logic                                              launch_stop_i,
    // descriptor queue
    output logic                                              desc_valid_o,
    input  logic                                              desc_ready_i,
    output nj_dma_pkg::nj_dma_desc_t                          desc_o,
    // allocation (same cycle as desc_valid_o, for the bookkeeping) and LAST_ID write
    output logic                                              alloc_o,
    output nj_dma_pkg::nj_dma_seq_t                           alloc_seq_o,
    output logic                                              last_id_we_o,
    output nj_dma_pkg::nj_dma_set_t                           last_id_set_o,
    output logic                     [                      31:0] last_id_o,
    // in-flight bookkeeping
    input  logic                                              done_i,
    output logic                     [                       7:0] count_o,
    output logic                                              active_o,
    output nj_dma_pkg::nj_dma_seq_t                           next_seq_o
);

  import nj_dma_pkg::*;

  localparam int unsigned ExtWidth = 50;  // signed extents: 32-bit base, 48-bit offsets
  localparam logic [ExtWidth-1:0] WindowLo = ExtWidth'(Cfg.ClusterBase);
  localparam logic [ExtWidth-1:0] TcdmHi = ExtWidth'(Cfg.ClusterBase) + ExtWidth'(Cfg.TcdmBytes);
  localparam logic [ExtWidth-1:0] WindowHi = ExtWidth'(Cfg.ClusterBase) + ExtWidth'(1 << 20);
  localparam logic [ExtWidth-1:0] AxiHi = ExtWidth'(1) << 32;
  localparam int unsigned CalcSteps = 6;  // four products, then two pipeline cycles

  if (Cfg.DmaQueueDepth > MaxQueueDepth) begin : gen_depth_check
    $error("nj_dma_launch: the ID tables allow at most 8 transfers in flight");
  end

  typedef enum logic [2:0] {
    LaunchIdle,
    LaunchCopy,
    LaunchCalc,
    LaunchBound,
    LaunchEnd,
    LaunchCheck,
    LaunchCommit
  } launch_state_e;

  launch_state_e state_q;
  launch_state_e state_d;
  logic [NumReq-1:0] arb_gnt;
  logic [IdxWidth-1:0] arb_idx;
  logic arb_valid;
  logic grant;
  logic [IdxWidth-1:0] req_idx_q;
  nj_dma_set_t set_q;
  nj_dma_stage_t stage_q;
  logic [2:0] step_q;
  logic [7:0] count_q;
  nj_dma_seq_t seq_q;

  // Extent pipeline
  logic signed [32:0] prod_hi_q;  // (reps-1) * stride[31:16], signed
  logic [31:0] prod_lo_q;  // (reps-1) * stride[15:0]
  logic signed [ExtWidth-1:0] off_q;
  logic signed [ExtWidth-1:0] neg_src_q;
  logic signed [ExtWidth-1:0] pos_src_q;
  logic signed [ExtWidth-1:0] neg_dst_q;
  logic signed [ExtWidth-1:0] pos_dst_q;
  logic signed [ExtWidth-1:0] lo_src_q;
  logic signed [ExtWidth-1:0] hi_src_q;
  logic signed [ExtWidth-1:0] lo_dst_q;
  logic signed [ExtWidth-1:0] hi_dst_q;
  logic to_tcdm_q;
  nj_dma_cause_e cause_q;
  nj_dma_cause_e cause_d;

  nj_rr_arbiter #(
      .NumReq(NumReq)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_valid_i),
      .advance_i  (grant),
      .gnt_o      (arb_gnt),
      .gnt_idx_o  (arb_idx),
      .gnt_valid_o(arb_valid)
  );

  assign grant = (state_q == LaunchIdle) && arb_valid && !launch_stop_i &&
                 (count_q < 8'(Cfg.DmaQueueDepth));
  assign gnt_o = grant ? arb_gnt : '0;

  always_comb begin : proc_state_next
    state_d = state_q;
    unique case (state_q)
      LaunchIdle: if (grant) state_d = LaunchCopy;
      LaunchCopy: state_d = LaunchCalc;
      LaunchCalc: if (step_q == 3'(CalcSteps - 1)) state_d = LaunchBound;
      LaunchBound: state_d = LaunchEnd;
      LaunchEnd: state_d = LaunchCheck;
      LaunchCheck: state_d = LaunchCommit;
      LaunchCommit: state_d = LaunchIdle;
      default: state_d = LaunchIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ctrl_regs
    if (!rst_ni) begin
      state_q <= LaunchIdle;
      step_q  <= '0;
      count_q <= '0;
      seq_q   <= '0;
    end else begin
      state_q <= state_d;
      step_q  <= (state_q == LaunchCalc) ? step_q + 1'b1 : '0;
      if (alloc_o && !done_i) begin
        count_q <= count_q + 1'b1;
      end else if (!alloc_o && done_i) begin
        count_q <= count_q - 1'b1;
      end
      if (alloc_o) begin
        seq_q <= seq_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_req_regs
    if (grant) begin
      req_idx_q <= arb_idx;
      set_q <= req_set_i[arb_idx];
    end
    if (state_q == LaunchCopy) begin
      stage_q <= stage_i[set_q];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Extents: step k multiplies dimension k (source d1, source d2, destination d1,
  // destination d2); the offset of step k-1 is formed and the one of step k-2 accumulated.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin : proc_extent
    logic [RepsWidth-1:0] reps;
    logic [31:0] stride;
    unique case (step_q[1:0])
      2'd0: begin
        reps = stage_q.reps1;
        stride = stage_q.src_stride1;
      end
      2'd1: begin
        reps = stage_q.reps2;
        stride = stage_q.src_stride2;
      end
      2'd2: begin
        reps = stage_q.reps1;
        stride = stage_q.dst_stride1;
      end
      default: begin
        reps = stage_q.reps2;
        stride = stage_q.dst_stride2;
      end
    endcase
    if (state_q == LaunchCalc) begin
      prod_lo_q <= 32'(reps - 1'b1) * 32'(stride[15:0]);
      prod_hi_q <= $signed({1'b0, reps - 1'b1}) * $signed(stride[31:16]);
      off_q <= (ExtWidth'(prod_hi_q) <<< 16) + $signed(ExtWidth'(prod_lo_q));
    end
    if (state_q == LaunchCopy) begin
      neg_src_q <= '0;
      pos_src_q <= '0;
      neg_dst_q <= '0;
      pos_dst_q <= '0;
    end else if ((state_q == LaunchCalc) && (step_q >= 3'd2)) begin
      if (step_q < 3'd4) begin
        if (off_q < 0) neg_src_q <= neg_src_q + off_q;
        else pos_src_q <= pos_src_q + off_q;
      end else begin
        if (off_q < 0) neg_dst_q <= neg_dst_q + off_q;
        else pos_dst_q <= pos_dst_q + off_q;
      end
    end
    if (state_q == LaunchBound) begin
      lo_src_q <= $signed(ExtWidth'(stage_q.src)) + neg_src_q;
      hi_src_q <= $signed(ExtWidth'(stage_q.src)) + pos_src_q;
      lo_dst_q <= $signed(ExtWidth'(stage_q.dst)) + neg_dst_q;
      hi_dst_q <= $signed(ExtWidth'(stage_q.dst)) + pos_dst_q;
    end
    if (state_q == LaunchEnd) begin
      // Highest byte: the highest row start plus LEN - 1 (LEN = 0 is refused anyway).
      hi_src_q <= hi_src_q + $signed(ExtWidth'(stage_q.len)) - ExtWidth'(1);
      hi_dst_q <= hi_dst_q + $signed(ExtWidth'(stage_q.len)) - ExtWidth'(1);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------
  logic unused_base;

  always_comb begin : proc_check
    logic src_in;
    logic dst_in;
    logic [31:0] tcdm_base;
    logic signed [ExtWidth-1:0] t_lo;
    logic signed [ExtWidth-1:0] t_hi;
    logic signed [ExtWidth-1:0] a_lo;
    logic signed [ExtWidth-1:0] a_hi;
    logic region_ok;
    src_in = (stage_q.src[31:20] == Cfg.ClusterBase[31:20]);
    dst_in = (stage_q.dst[31:20] == Cfg.ClusterBase[31:20]);
    tcdm_base = dst_in ? stage_q.dst : stage_q.src;
    t_lo = dst_in ? lo_dst_q : lo_src_q;
    t_hi = dst_in ? hi_dst_q : hi_src_q;
    a_lo = dst_in ? lo_src_q : lo_dst_q;
    a_hi = dst_in ? hi_src_q : hi_dst_q;
    unused_base = ^tcdm_base[31:20];
    region_ok = (t_lo >= $signed(WindowLo)) && (t_hi < $signed(TcdmHi)) &&
                (a_lo >= 0) && (a_hi < $signed(AxiHi)) &&
                ((a_hi < $signed(WindowLo)) || (a_lo >= $signed(WindowHi)));
    if ((stage_q.len == '0) || (stage_q.reps1 == '0) || (stage_q.reps2 == '0)) begin
      cause_d = CauseZeroLen;
    end else if (src_in == dst_in) begin
      cause_d = CauseSides;
    end else if (32'(tcdm_base[19:0]) >= Cfg.TcdmBytes) begin
      cause_d = CauseNotTcdm;
    end else if (!region_ok) begin
      cause_d = CauseRegion;
    end else begin
      cause_d = CauseNone;
    end
  end

  always_ff @(posedge clk_i) begin : proc_cause_reg
    if (state_q == LaunchCheck) begin
      cause_q   <= cause_d;
      to_tcdm_q <= (stage_q.dst[31:20] == Cfg.ClusterBase[31:20]);
    end
  end

  // The queue push leaves the unit from a register: the commit follows the check cycle, so
  // the check's result is the commit's allocation one cycle early.
  logic desc_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_desc_valid_reg
    if (!rst_ni) begin
      desc_valid_q <= 1'b0;
    end else begin
      desc_valid_q <= (state_q == LaunchCheck) && (cause_d == CauseNone);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------------------
  logic commit;
  logic [31:0] rsp_data_q;

  assign commit = (state_q == LaunchCommit);
  assign alloc_o = commit && (cause_q == CauseNone);
  assign alloc_seq_o = seq_q;
  assign desc_valid_o = desc_valid_q;
  assign desc_o.seq = seq_q;
  assign desc_o.set = set_q;
  assign desc_o.to_tcdm = to_tcdm_q;
  assign desc_o.stage = stage_q;

  always_ff @(posedge clk_i) begin : proc_rsp_data
    if (commit) begin
      rsp_data_q <= (cause_q == CauseNone) ? {16'h0000, seq_q} :
                                             {1'b1, 3'b000, cause_q, 24'h000000};
    end
  end

  // The response is registered: one cycle after the commit.
  logic rsp_pulse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_rsp_valid
    if (!rst_ni) begin
      rsp_pulse_q <= 1'b0;
    end else begin
      rsp_pulse_q <= commit;
    end
  end

  always_comb begin : proc_rsp
    rsp_valid_o = '0;
    rsp_valid_o[req_idx_q] = rsp_pulse_q;
  end

  assign rsp_data_o = rsp_data_q;
  assign last_id_we_o = rsp_pulse_q;
  assign last_id_set_o = set_q;
  assign last_id_o = rsp_data_q;
  assign count_o = count_q;
  assign active_o = (state_q != LaunchIdle);
  assign next_seq_o = seq_q;

  // The queue has room whenever the in-flight count allows a grant.
  logic unused_desc_ready;
  assign unused_desc_ready = desc_ready_i;

endmodule
