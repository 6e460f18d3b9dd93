// nj_power_axi_mon_checker: the outstanding-transaction counters of nj_power_axi_mon never
// overflow or underflow (a B or last R always has an accepted AW or AR behind it).
module nj_power_axi_mon_checker #(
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

  a_wr_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_fire_i && !aw_fire_i |-> wr_cnt_i != '0)
  else $error("power AXI monitor: B without an outstanding write");
  a_rd_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rlast_fire_i && !ar_fire_i |-> rd_cnt_i != '0)
  else $error("power AXI monitor: last R without an outstanding read");
  a_wr_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_fire_i && !b_fire_i |-> wr_cnt_i != '1)
  else $error("power AXI monitor: write counter overflow");
  a_rd_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_fire_i && !rlast_fire_i |-> rd_cnt_i != '1)
  else $error("power AXI monitor: read counter overflow");

endmodule
