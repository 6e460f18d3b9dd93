// nj_power_mtime: mtime, counted in the SoC clock domain, and the timer term of QACTIVE.
//
// rtc_i crosses into the SoC domain (nj_cdc_sync, reset 1); soc_mtime_q counts its rising
// edges (a cycle with the synchronized level 1 after one with it 0, so a level high at the
// release is no edge), and runs while clk_i is stopped. The count crosses to the cluster
// domain Gray-coded (a SoC-domain register, one nj_tech_sync per bit) and is decoded into
// mtime_o: consecutive counts differ in one bit and are at least four SoC cycles apart, so
// mtime_o is always a value the counter held and never decreases. mtimecmp_min_i (the least
// MTIMECMP) crosses to the SoC domain through nj_cdc_handshake whenever it differs from the
// value last sent; soc_timer_pending_o is the SoC count >= that copy, in two registered
// stages. cmp_busy_o: the SoC copy may lag mtimecmp_min_i (mtimecmp_settling_i, or a value
// not yet taken by the crossing; once taken, the SoC side loads it without clk_i). Resets:
// the system resets of both domains. Latency: soc_mtime_q 3 SoC edges after an rtc_i edge,
// mtime_o 3 clk_i edges later; soc_timer_pending_o 2 SoC cycles after soc_mtime_q or the SoC
// copy changes.
module nj_power_mtime (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        soc_clk_i,
    input  logic        soc_rst_ni,
    // real-time clock (asynchronous level)
    input  logic        rtc_i,
    // cluster domain
    input  logic [63:0] mtimecmp_min_i,
    input  logic        mtimecmp_settling_i,
    output logic [63:0] mtime_o,
    output logic        cmp_busy_o,
    // SoC domain
    output logic        soc_timer_pending_o
);

  localparam int unsigned TimeWidth = 64;
  localparam int unsigned DecodeSteps = $clog2(TimeWidth);

  typedef logic [TimeWidth-1:0] nj_time_t;

  logic     soc_rtc_sync;
  logic     soc_rtc_q;
  logic     soc_rtc_rise;
  nj_time_t soc_mtime_q;
  nj_time_t soc_mtime_d;
  nj_time_t soc_gray_q;
  nj_time_t gray_sync;
  nj_time_t mtime_d;
  nj_time_t mtime_q;
  nj_time_t cmp_sent_q;
  logic     cmp_src_valid;
  logic     cmp_src_ready;
  logic     cmp_src_fire;
  logic     soc_cmp_valid;
  nj_time_t soc_cmp_data;
  nj_time_t soc_cmp_q;
  logic     soc_hi_gt_q;
  logic     soc_hi_eq_q;
  logic     soc_lo_ge_q;
  logic     soc_pending_q;

  // ---------------------------------------------------------------------------------------
  // SoC domain: rtc_i edges, the count and its Gray code (both registers, loaded together).
  // ---------------------------------------------------------------------------------------
  // Reset 1, like soc_rtc_q: a high rtc_i at the release is no edge.
  nj_cdc_sync #(
      .Width     (1),
      .ResetValue(1'b1)
  ) u_rtc_sync (
      .clk_i (soc_clk_i),
      .rst_ni(soc_rst_ni),
      .d_i   (rtc_i),
      .q_o   (soc_rtc_sync)
  );

  assign soc_rtc_rise = soc_rtc_sync && !soc_rtc_q;
  assign soc_mtime_d  = soc_mtime_q + TimeWidth'(1);

  always_ff @(posedge soc_clk_i or negedge soc_rst_ni) begin : proc_soc_count
    if (!soc_rst_ni) begin
      soc_rtc_q   <= 1'b1;
      soc_mtime_q <= '0;
      soc_gray_q  <= '0;
    end else begin
      soc_rtc_q <= soc_rtc_sync;
      if (soc_rtc_rise) begin
        soc_mtime_q <= soc_mtime_d;
        soc_gray_q  <= soc_mtime_d ^ (soc_mtime_d >> 1);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Cluster domain: the synchronized Gray code, decoded (bit i is the XOR of bits 63 to i,
  // a prefix in DecodeSteps levels) into mtime_q. Each bit has a two-flop synchronizer of
  // its own, as the gray pointers of nj_cdc_fifo: the bits are coherent because only one
  // changes per count and the crossing's maximum delay (one cluster period) bounds their
  // skew, well below the four SoC cycles between counts.
  // ---------------------------------------------------------------------------------------
  for (genvar b = 0; b < TimeWidth; b++) begin : gen_gray_sync
    nj_tech_sync #(
        .Stages    (2),
        .ResetValue(1'b0)
    ) u_sync (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   (soc_gray_q[b]),
        .q_o   (gray_sync[b])
    );
  end

  always_comb begin : proc_gray_decode
    mtime_d = gray_sync;
    for (int unsigned s = 0; s < DecodeSteps; s++) begin
      mtime_d = mtime_d ^ (mtime_d >> (1 << s));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_mtime
    if (!rst_ni) begin
      mtime_q <= '0;
    end else begin
      mtime_q <= mtime_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // The least MTIMECMP to the SoC domain. cmp_sent_q: the value the crossing last took
  // (reset all ones, the reset value of every MTIMECMP and of the SoC copy).
  // ---------------------------------------------------------------------------------------
  assign cmp_src_valid = (mtimecmp_min_i != cmp_sent_q);
  assign cmp_src_fire  = cmp_src_valid && cmp_src_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_cmp_sent
    if (!rst_ni) begin
      cmp_sent_q <= '1;
    end else if (cmp_src_fire) begin
      cmp_sent_q <= mtimecmp_min_i;
    end
  end

  nj_cdc_handshake #(
      .data_t(nj_time_t)
  ) u_cmp_cdc (
      .src_clk_i  (clk_i),
      .src_rst_ni (rst_ni),
      .src_valid_i(cmp_src_valid),
      .src_ready_o(cmp_src_ready),
      .src_data_i (mtimecmp_min_i),
      .dst_clk_i  (soc_clk_i),
      .dst_rst_ni (soc_rst_ni),
      .dst_valid_o(soc_cmp_valid),
      .dst_ready_i(1'b1),
      .dst_data_o (soc_cmp_data)
  );

  // ---------------------------------------------------------------------------------------
  // SoC domain: the copy and soc_mtime_q >= copy (halves, then their combination).
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge soc_clk_i or negedge soc_rst_ni) begin : proc_soc_cmp
    if (!soc_rst_ni) begin
      soc_cmp_q     <= '1;
      soc_hi_gt_q   <= 1'b0;
      soc_hi_eq_q   <= 1'b0;
      soc_lo_ge_q   <= 1'b0;
      soc_pending_q <= 1'b0;
    end else begin
      if (soc_cmp_valid) begin
        soc_cmp_q <= soc_cmp_data;
      end
      soc_hi_gt_q   <= (soc_mtime_q[63:32] > soc_cmp_q[63:32]);
      soc_hi_eq_q   <= (soc_mtime_q[63:32] == soc_cmp_q[63:32]);
      soc_lo_ge_q   <= (soc_mtime_q[31:0] >= soc_cmp_q[31:0]);
      soc_pending_q <= soc_hi_gt_q || (soc_hi_eq_q && soc_lo_ge_q);
    end
  end

  assign mtime_o             = mtime_q;
  assign cmp_busy_o          = mtimecmp_settling_i || cmp_src_valid;
  assign soc_timer_pending_o = soc_pending_q;

endmodule
