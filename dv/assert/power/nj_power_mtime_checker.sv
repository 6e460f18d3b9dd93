// nj_power_mtime_checker: concurrent assertions on mtime in nj_power_mtime. Attached by bind
// (nj_power_bind.sv); no effect on the design.
//
// The SoC-domain count steps by at most one per SoC cycle and its Gray register always
// encodes it; the cluster-domain copy never decreases (every value it takes is one the
// count held); the SoC copy of the least mtimecmp changes only when the crossing delivers.
module nj_power_mtime_checker (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        soc_clk_i,
    input logic        soc_rst_ni,
    input logic [63:0] soc_mtime_i,
    input logic [63:0] soc_gray_i,
    input logic [63:0] mtime_i,
    input logic [63:0] soc_cmp_i,
    input logic        soc_cmp_valid_i
);

  // Reset seen, per domain (see nj_power_checker).
  logic rst_seen_q;
  logic soc_rst_seen_q;
  initial rst_seen_q = 1'b0;
  initial soc_rst_seen_q = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin : proc_rst_seen
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  always @(posedge soc_clk_i or negedge soc_rst_ni) begin : proc_soc_rst_seen
    if (!soc_rst_ni) soc_rst_seen_q <= 1'b1;
  end

  a_soc_step :
  assert property (@(posedge soc_clk_i) disable iff (!soc_rst_ni || !soc_rst_seen_q)
      (soc_mtime_i == $past(
      soc_mtime_i
  )) || (soc_mtime_i == $past(
      soc_mtime_i
  ) + 64'd1))
  else $error("power mtime: SoC count stepped by more than one");

  a_soc_gray :
  assert property (@(posedge soc_clk_i) disable iff (!soc_rst_ni || !soc_rst_seen_q)
      soc_gray_i == (soc_mtime_i ^ (soc_mtime_i >> 1)))
  else $error("power mtime: Gray register does not encode the count");

  a_soc_cmp :
  assert property (@(posedge soc_clk_i) disable iff (!soc_rst_ni || !soc_rst_seen_q) $changed(
      soc_cmp_i
  ) |-> $past(
      soc_cmp_valid_i
  ))
  else $error("power mtime: SoC copy of mtimecmp changed without a transfer");

  a_monotonic :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $past(
      rst_ni
  ) |-> (mtime_i >= $past(
      mtime_i
  )))
  else $error("power mtime: mtime decreased (%0d after %0d)", mtime_i, $past(mtime_i));

endmodule
