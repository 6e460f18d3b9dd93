// nj_power_axi_mon_checker: the outstanding-transaction counters of nj_power_axi_mon and
// nj_power_qactive stay within MaxTxn, the bound their width is derived from (the most
// transactions per direction the observed port can hold, power chapter "Counter widths"),
// and every B or last R has an accepted AW or AR behind it. Rule for a response at a count
// of zero (a stray response): with StrayRsp it is legal only as the answer to a transaction
// the port had outstanding when its reset (the system reset) was last asserted, which the
// reset dropped from the count while the SoC, not reset by ndmreset, may still answer it.
// The checker adds the counts the monitor held at each assertion of rst_ni to the responses
// it allows at zero, and each stray response uses one; a B or last R at zero beyond them is
// a mismatch. Without StrayRsp (the SoC face of the host bridge, whose responses come only
// from the bridge, reset with the counts) every response at zero is a mismatch.
module nj_power_axi_mon_checker #(
    parameter int unsigned MaxTxn   = 48,
    parameter int unsigned CntWidth = 6,
    parameter bit          StrayRsp = 1'b0
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [CntWidth-1:0] wr_cnt_i,
    input logic [CntWidth-1:0] rd_cnt_i,
    input logic                aw_fire_i,
    input logic                b_fire_i,
    input logic                ar_fire_i,
    input logic                rlast_fire_i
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
  else $error("nj_power_axi_mon_checker: rst_ni high at two clock edges and never asserted");

  // Responses allowed at a count of zero: the counts held when rst_ni was asserted, less
  // the stray responses seen since. Checker state on no reset (each reset adds to it);
  // wr_held_q, rd_held_q: the counts after the last clock edge out of reset (that edge's
  // handshakes included), which the reset drops.
  logic        wr_stray;
  logic        rd_stray;
  int unsigned wr_dropped_q;
  int unsigned rd_dropped_q;
  int unsigned wr_held_q;
  int unsigned rd_held_q;
  logic        run_q;
  initial begin
    wr_dropped_q = 0;
    rd_dropped_q = 0;
    wr_held_q    = 0;
    rd_held_q    = 0;
    run_q        = 1'b0;
  end

  assign wr_stray = b_fire_i && (wr_cnt_i == '0);
  assign rd_stray = rlast_fire_i && (rd_cnt_i == '0);

  always @(posedge clk_i or negedge rst_ni) begin : proc_dropped
    if (!rst_ni) begin
      if (run_q && rst_seen_q) begin
        wr_dropped_q <= wr_dropped_q + wr_held_q;
        rd_dropped_q <= rd_dropped_q + rd_held_q;
      end
      run_q <= 1'b0;
    end else begin
      run_q     <= 1'b1;
      wr_held_q <= int'(wr_cnt_i) + int'(aw_fire_i) - int'(b_fire_i && !wr_stray);
      rd_held_q <= int'(rd_cnt_i) + int'(ar_fire_i) - int'(rlast_fire_i && !rd_stray);
      if (wr_stray && (wr_dropped_q != 0)) wr_dropped_q <= wr_dropped_q - 1;
      if (rd_stray && (rd_dropped_q != 0)) rd_dropped_q <= rd_dropped_q - 1;
    end
  end

  a_wr_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      wr_stray |-> StrayRsp && (wr_dropped_q != 0))
  else $error("power AXI monitor: B without an outstanding write or one dropped at a reset");
  a_rd_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      rd_stray |-> StrayRsp && (rd_dropped_q != 0))
  else $error("power AXI monitor: last R without an outstanding read or one dropped at a reset");
  if (MaxTxn >= (2 ** CntWidth)) begin : gen_width_check
    $error("nj_power_axi_mon_checker: MaxTxn does not fit the counters");
  end

  // At most MaxTxn outstanding, and none accepted beyond it.
  a_wr_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      (wr_cnt_i <= CntWidth'(MaxTxn)) &&
      (!aw_fire_i || b_fire_i || (wr_cnt_i < CntWidth'(MaxTxn))))
  else $error("power outstanding counter: more than %0d writes", MaxTxn);
  a_rd_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      (rd_cnt_i <= CntWidth'(MaxTxn)) &&
      (!ar_fire_i || rlast_fire_i || (rd_cnt_i < CntWidth'(MaxTxn))))
  else $error("power outstanding counter: more than %0d reads", MaxTxn);

endmodule
