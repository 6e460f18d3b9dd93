// nj_power_axi_mon_checker: the outstanding-transaction counters of nj_power_axi_mon and
// nj_power_qactive stay within MaxTxn, the bound their width is derived from (the most
// transactions per direction the observed port can hold, power chapter "Counter widths"),
// and every B or last R has an accepted AW or AR behind it: no response arrives at a count
// of zero (the SoC-face drains keep the answers to transactions dropped at a system reset
// away from the cluster's ports).
module nj_power_axi_mon_checker #(
    parameter int unsigned MaxTxn   = 48,
    parameter int unsigned CntWidth = 6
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

  logic wr_stray;
  logic rd_stray;
  assign wr_stray = b_fire_i && (wr_cnt_i == '0);
  assign rd_stray = rlast_fire_i && (rd_cnt_i == '0);

  a_wr_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) !wr_stray)
  else $error("power AXI monitor: B without an outstanding write");
  a_rd_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) !rd_stray)
  else $error("power AXI monitor: last R without an outstanding read");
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
