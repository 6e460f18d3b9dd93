// nj_ctrl_timer_checker: concurrent assertions on the least mtimecmp of nj_ctrl_timer.
//
// mtimecmp_min_o changes only at a clock edge at which mtimecmp_settling_o is high, so a
// reader that sees the flag low has the minimum of every write and mie.MTIE change before
// it; a MTIMECMP write or a change of mtie_i raises the flag in the next cycle; with the flag
// low the output is the least mtimecmp of the present harts whose mie.MTIE was 1 in the
// previous cycle (mtie_i as sampled at the last edge; all ones for none).
module nj_ctrl_timer_checker #(
    parameter int unsigned NumHarts = 2
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic [NumHarts-1:0][63:0] mtimecmp_i,
    input logic                      mtimecmp_write_i,
    input logic [NumHarts-1:0]       mtie_i,
    input logic [63:0]               mtimecmp_min_o,
    input logic                      mtimecmp_settling_o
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
  else $error("nj_ctrl_timer_checker: rst_ni high at two clock edges and never asserted");

  // mie.MTIE as sampled at the last clock edge (reset 0: no hart's timer enabled).
  logic [NumHarts-1:0] mtie_q;
  always @(posedge clk_i or negedge rst_ni) begin : proc_mtie
    if (!rst_ni) mtie_q <= '0;
    else mtie_q <= mtie_i;
  end

  logic [63:0] least;
  always_comb begin : proc_least
    least = '1;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (mtie_q[h] && (mtimecmp_i[h] < least)) least = mtimecmp_i[h];
    end
  end

  a_min_changes_while_settling :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $changed(
      mtimecmp_min_o
  ) |-> $past(
      mtimecmp_settling_o
  ))
  else $error("ctrl timer: least mtimecmp changed without the settling flag");

  a_write_settles :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      mtimecmp_write_i |=> mtimecmp_settling_o)
  else $error("ctrl timer: MTIMECMP write without the settling flag");

  a_mtie_change_settles :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      (mtie_i != mtie_q) |=> mtimecmp_settling_o)
  else $error("ctrl timer: mie.MTIE change without the settling flag");

  a_min_when_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      !mtimecmp_settling_o |-> (mtimecmp_min_o == least))
  else $error("ctrl timer: least mtimecmp %h, expected %h", mtimecmp_min_o, least);

endmodule
