// nj_core_counter_checker: the counters of nj_core_csr, whose updates are registered and
// applied one cycle later, read as counters updated in the cycle of each write or
// increment.
//
// A reference copy of mcycle and minstret is kept here with the update rule of the core
// chapter (a CSR write of a half takes precedence over the increment of that cycle; the
// upper half increments when the lower one wraps). In every cycle after reset the values
// the CSR file returns on a read (its *_arch values) equal the reference.
module nj_core_counter_checker (
    input logic        clk_i,
    input logic        rst_ni,
    // this cycle's counter writes and increments
    input logic        mcycle_lo_wr_i,
    input logic        mcycle_hi_wr_i,
    input logic        minstret_lo_wr_i,
    input logic        minstret_hi_wr_i,
    input logic        mcycle_inc_i,
    input logic        minstret_inc_i,
    input logic [31:0] wdata_i,
    // the values a read returns
    input logic [63:0] mcycle_i,
    input logic [63:0] minstret_i
);

  // Reset seen: the properties hold once the checker has seen its reset asserted. A reset
  // net that starts low has no falling edge, so the flops it resets (and this checker's
  // own state) keep random initial values up to the first clock edge, where a reset net
  // driven by a synchronizer flop may still show its random initial high value. A reset
  // never seen asserted while its clock runs fails the rst_seen assertion (never disabled).
  logic rst_seen_q;
  initial rst_seen_q = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin : proc_rst_seen
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  a_rst_seen :
  assert property (@(posedge clk_i) disable iff (1'b0)
      rst_ni && !rst_seen_q |=> !rst_ni || rst_seen_q)
  else $error("nj_core_counter_checker: rst_ni high at two clock edges and never asserted");

  logic [31:0] ref_mcycle_lo_q;
  logic [31:0] ref_mcycle_hi_q;
  logic [31:0] ref_minstret_lo_q;
  logic [31:0] ref_minstret_hi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_reference
    if (!rst_ni) begin
      ref_mcycle_lo_q   <= '0;
      ref_mcycle_hi_q   <= '0;
      ref_minstret_lo_q <= '0;
      ref_minstret_hi_q <= '0;
    end else begin
      if (mcycle_lo_wr_i) begin
        ref_mcycle_lo_q <= wdata_i;
      end else if (mcycle_inc_i) begin
        ref_mcycle_lo_q <= ref_mcycle_lo_q + 32'd1;
      end
      if (mcycle_hi_wr_i) begin
        ref_mcycle_hi_q <= wdata_i;
      end else if (mcycle_inc_i && !mcycle_lo_wr_i && (&ref_mcycle_lo_q)) begin
        ref_mcycle_hi_q <= ref_mcycle_hi_q + 32'd1;
      end
      if (minstret_lo_wr_i) begin
        ref_minstret_lo_q <= wdata_i;
      end else if (minstret_inc_i) begin
        ref_minstret_lo_q <= ref_minstret_lo_q + 32'd1;
      end
      if (minstret_hi_wr_i) begin
        ref_minstret_hi_q <= wdata_i;
      end else if (minstret_inc_i && !minstret_lo_wr_i && (&ref_minstret_lo_q)) begin
        ref_minstret_hi_q <= ref_minstret_hi_q + 32'd1;
      end
    end
  end

  a_mcycle_value :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      mcycle_i == {ref_mcycle_hi_q, ref_mcycle_lo_q})
  else $error("nj_core_csr: mcycle %h, expected %h", mcycle_i, {ref_mcycle_hi_q, ref_mcycle_lo_q});

  a_minstret_value :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      minstret_i == {ref_minstret_hi_q, ref_minstret_lo_q})
  else
    $error(
        "nj_core_csr: minstret %h, expected %h", minstret_i, {ref_minstret_hi_q, ref_minstret_lo_q}
    );

endmodule
