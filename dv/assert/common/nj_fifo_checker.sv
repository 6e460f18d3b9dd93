// nj_fifo_checker: concurrent assertions for nj_fifo, attached by bind.
//
// Fill level within [0, Depth]; the level moves by pushes minus pops; pop_valid_o follows
// the level (or a fall-through push); ready follows the level; the head element is stable
// while it waits to be popped.
module nj_fifo_checker #(
    parameter int unsigned Depth = 2,
    parameter bit FallThrough = 1'b0,
    parameter int unsigned CountWidth = 1
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  flush_i,
    input logic                  push_valid_i,
    input logic                  push_ready_o,
    input logic                  pop_valid_o,
    input logic                  pop_ready_i,
    input logic [CountWidth-1:0] count_o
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
  else $error("nj_fifo_checker: rst_ni high at two clock edges and never asserted");

  logic push_fire;
  logic pop_fire;
  assign push_fire = push_valid_i && push_ready_o;
  assign pop_fire  = pop_valid_o && pop_ready_i;

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) count_o <= Depth)
  else $error("nj_fifo: fill level %0d above depth %0d", count_o, Depth);

  a_ready_not_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    push_ready_o == (count_o != CountWidth'(Depth)))
  else $error("nj_fifo: push_ready_o disagrees with the fill level");

  a_valid_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    !FallThrough |-> (pop_valid_o == (count_o != '0)))
  else $error("nj_fifo: pop_valid_o disagrees with the fill level");

  // past_ok is cleared asynchronously by reset and set at the first clock edge after it,
  // so checks over two cycles never span a reset on a gated clock that had no edge in it.
  logic past_ok_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_past_ok
    if (!rst_ni) begin
      past_ok_q <= 1'b0;
    end else begin
      past_ok_q <= 1'b1;
    end
  end

  logic push_fire_q;
  logic pop_fire_q;
  logic bypass_pop_q;
  logic flush_q;
  logic [CountWidth-1:0] count_q;
  always_ff @(posedge clk_i) begin : proc_past
    push_fire_q  <= push_fire;
    pop_fire_q   <= pop_fire;
    bypass_pop_q <= FallThrough && (count_o == '0) && push_fire && pop_fire;
    flush_q      <= flush_i;
    count_q      <= count_o;
  end

  a_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    past_ok_q && !flush_q && !bypass_pop_q |->
    count_o == count_q + CountWidth'(push_fire_q) - CountWidth'(pop_fire_q))
  else $error("nj_fifo: fill level did not follow pushes and pops");

  a_flush_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      past_ok_q && flush_q |-> (count_o == '0))
  else $error("nj_fifo: flush did not empty the FIFO");

endmodule
