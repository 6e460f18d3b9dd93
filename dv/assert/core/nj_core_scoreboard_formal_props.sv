// nj_core_scoreboard_formal_props: proved properties of nj_core_scoreboard (bound from
// nj_core_formal_bind in simulation and from the proof harness in dv/formal).
//
// Interface rules of the core (assumptions in the proof, assertions in simulation): an
// allocation only while the scoreboard is not full (execute stalls on full_o) and only of a
// register that is not busy or is released in the same cycle (the WAW stall in decode); a
// release only of a busy register. Properties: the count of outstanding entries equals the
// number of busy registers, never exceeds Depth (eight in both shipped configurations) and
// never goes below zero; full_o and empty_o follow the count; x0 is never busy. Under
// FORMAL the rules are assumptions and the properties immediate assertions; otherwise all
// are concurrent assertions for simulation.
module nj_core_scoreboard_formal_props #(
    parameter int unsigned Depth = 8,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  alloc_i,
    input logic [           4:0] alloc_rd_i,
    input logic                  release_i,
    input logic [           4:0] release_rd_i,
    input logic [          31:0] busy_o,
    input logic                  full_o,
    input logic                  empty_o,
    input logic [CountWidth-1:0] count_i
);

  // Reset seen: the properties hold once the checker has seen its reset asserted. A reset
  // net that starts low has no falling edge, so the flops it resets (and this checker's
  // own state) keep random initial values up to the first clock edge, where a reset net
  // driven by a synchronizer flop may still show its random initial high value. A reset
  // never seen asserted while its clock runs fails the rst_seen assertion (never disabled).
`ifdef FORMAL
  logic rst_seen_q;
  assign rst_seen_q = 1'b1;
`else
  logic rst_seen_q;
  initial rst_seen_q = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin : proc_rst_seen
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  a_rst_seen :
  assert property (@(posedge clk_i) disable iff (1'b0)
      rst_ni && !rst_seen_q |=> !rst_ni || rst_seen_q)
  else $error("nj_core_scoreboard_formal_props: rst_ni high at two clock edges and never asserted");
`endif

  logic       alloc_valid;
  logic       release_valid;
  logic [5:0] busy_count;
  logic       alloc_legal;
  logic       release_legal;
  logic       full_legal;

  assign alloc_valid = alloc_i && (alloc_rd_i != 5'd0);
  assign release_valid = release_i && (release_rd_i != 5'd0);

  always_comb begin : proc_busy_count
    busy_count = '0;
    for (int unsigned r = 0; r < 32; r++) begin
      busy_count = busy_count + 6'(busy_o[r]);
    end
  end

  assign alloc_legal = !alloc_valid || !busy_o[alloc_rd_i] ||
                       (release_valid && (release_rd_i == alloc_rd_i));
  assign release_legal = !release_valid || busy_o[release_rd_i];
  assign full_legal = !alloc_valid || !full_o;

`ifdef FORMAL
  always_comb begin : proc_assume
    if (rst_ni) begin
      assume (alloc_legal);
      assume (release_legal);
      assume (full_legal);
    end
  end

  always_comb begin : proc_assert
    if (rst_ni) begin
      assert (6'(count_i) == busy_count);
      assert (count_i <= CountWidth'(Depth));
      assert (full_o == (count_i == CountWidth'(Depth)));
      assert (empty_o == (count_i == '0));
      assert (!busy_o[0]);
      if (release_valid) assert (count_i != '0);
    end
  end

  always_comb begin : proc_cover
    if (rst_ni) begin
      cover (full_o && release_valid && alloc_valid);
    end
  end
`else
  a_alloc_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) alloc_legal)
  else $error("scoreboard: allocation of busy register x%0d", alloc_rd_i);

  a_release_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) release_legal)
  else $error("scoreboard: release of register x%0d that is not busy", release_rd_i);

  a_full_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) full_legal)
  else $error("scoreboard: allocation while full");

  a_count_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) 6'(count_i) == busy_count)
  else $error("scoreboard: count %0d differs from %0d busy registers", count_i, busy_count);

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      count_i <= CountWidth'(Depth))
  else $error("scoreboard: count %0d above Depth", count_i);

  a_full_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    (full_o == (count_i == CountWidth'(Depth))) && (empty_o == (count_i == '0)))
  else $error("scoreboard: full_o or empty_o differs from the count");

  a_x0_never_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) !busy_o[0])
  else $error("scoreboard: x0 busy");

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      release_valid |-> count_i != '0)
  else $error("scoreboard: release with no entry outstanding");
`endif

endmodule
