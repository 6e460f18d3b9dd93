// nj_fpss_hazard_formal: proof harness of the in-flight write tracking nj_fpss_hazard for
// SymbiYosys.
//
// One FP register is followed (trk_rd_q, a free constant); the harness counts the writers of
// it in flight: issued by S0 (set_i) and not yet written or dropped (a clear on port A or
// B). Free inputs under the issue stage's rules (FP subsystem chapter, issue stage rule 2;
// assumptions here): S0 issues a writer of a register only while none is in flight, or
// while the one in flight completes in the same cycle, or with set_skip_i while the one in
// flight is a pipelined FPU operation that completes on port A in the next cycle (and does
// not complete now); set_skip_i only with set_i; a clear only of a register with a writer
// in flight, never on both ports for one register in a cycle (a_wb_ports_distinct of
// nj_fpss_checker). Reset is asserted in the first cycle and may be asserted again at any
// time. Proved for the followed register: its pending bit is set exactly while a writer of
// it is in flight (from the cycle after the set to the cycle after the last clear; a set
// and a clear in one cycle leave it set); a port-A clear of it is effective (clr_a_eff_o)
// exactly when no other writer remains, and reported as the overtaken writer's
// (clr_a_skip_o) exactly when the overtaking one does. Without FORMAL the same properties
// are concurrent assertions.
module nj_fpss_hazard_formal (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       set_i,
    input logic [4:0] set_rd_i,
    input logic       set_skip_i,
    input logic       clr_a_i,
    input logic [4:0] clr_a_rd_i,
    input logic       clr_b_i,
    input logic [4:0] clr_b_rd_i
);

  logic [31:0] pending;
  logic        clr_a_eff;
  logic        clr_a_skip;

  nj_fpss_hazard u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .set_i       (set_i),
      .set_rd_i    (set_rd_i),
      .set_skip_i  (set_skip_i),
      .clr_a_i     (clr_a_i),
      .clr_a_rd_i  (clr_a_rd_i),
      .clr_b_i     (clr_b_i),
      .clr_b_rd_i  (clr_b_rd_i),
      .pending_o   (pending),
      .clr_a_eff_o (clr_a_eff),
      .clr_a_skip_o(clr_a_skip)
  );

  // The followed register: a free constant (a register that only keeps its initial value).
  logic [4:0] trk_rd_q;

  always_ff @(posedge clk_i) begin : proc_track
    trk_rd_q <= trk_rd_q;
  end

  logic       trk_set;
  logic       trk_clr_a;
  logic       trk_clr_b;
  logic       trk_clr;
  logic [1:0] writers_q;  // writers of the followed register in flight
  logic       skip_due_q;  // an overtaking set in the previous cycle
  logic [4:0] skip_rd_q;

  assign trk_set = set_i && (set_rd_i == trk_rd_q);
  assign trk_clr_a = clr_a_i && (clr_a_rd_i == trk_rd_q);
  assign trk_clr_b = clr_b_i && (clr_b_rd_i == trk_rd_q);
  assign trk_clr = trk_clr_a || trk_clr_b;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_writers
    if (!rst_ni) begin
      writers_q  <= '0;
      skip_due_q <= 1'b0;
      skip_rd_q  <= '0;
    end else begin
      writers_q  <= writers_q + 2'(trk_set) - 2'(trk_clr);
      skip_due_q <= set_skip_i;
      skip_rd_q  <= set_rd_i;
    end
  end

  // Rules of the issue stage for the followed register and the overtaken writer's port-A
  // write in the cycle after an overtaking set.
  logic env_ok;
  assign env_ok = (!trk_set || ((writers_q == 2'd0) && !set_skip_i) ||
                  ((writers_q == 2'd1) && (set_skip_i ? !trk_clr : trk_clr))) &&
                  (!set_skip_i || set_i) &&
                  (!trk_clr || (writers_q != 2'd0)) && !(trk_clr_a && trk_clr_b) &&
                  (!skip_due_q || (clr_a_i && (clr_a_rd_i == skip_rd_q)));

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin : proc_init
    init_q <= 1'b0;
  end

  always_comb begin : proc_assume
    if (init_q) assume (!rst_ni);
    if (rst_ni) assume (env_ok);
  end

  always_comb begin : proc_assert
    if (rst_ni && !init_q) begin
      assert (writers_q <= 2'd2);
      assert (pending[trk_rd_q] == (writers_q != 2'd0));
      if (trk_clr_a) begin
        assert (clr_a_eff == (writers_q == 2'd1));
        assert (clr_a_skip == (writers_q == 2'd2));
      end
    end
  end

  always_comb begin : proc_cover
    if (rst_ni && !init_q) begin
      cover (trk_clr_a && clr_a_skip);
      cover (trk_set && trk_clr_b);
      cover (trk_set && trk_clr_a && clr_a_eff);
    end
  end
`else
  a_env :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_ok);

  a_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      writers_q <= 2'd2 && pending[trk_rd_q] == (writers_q != 2'd0));

  a_clr_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_clr_a |-> clr_a_eff == (writers_q == 2'd1) && clr_a_skip == (writers_q == 2'd2));
`endif

endmodule
