// nj_tech_sync (formal model): the synchronizer wrapper with metastability, for
// SymbiYosys proofs with multiclock on; read in place of rtl/tech/nj_tech_sync.sv.
//
// Same ports, parameters and latency as the wrapper (Stages flops on clk_i, reset to
// ResetValue). The first stage may resolve late: when d_i changed in the solver step just
// before a clk_i edge (a transition inside the flop's setup and hold window), a free choice
// per bit and per edge (in nj_formal_meta_sample) samples the old value instead of
// the new one, so the new value enters the chain one clk_i cycle late. A transition an
// earlier step before the edge is settled and sampled as it is. Clock edges are free in
// the proofs, so every placement of a source edge against a clk_i edge occurs; an edge
// of the source in the same step as the clk_i edge is sampled as the old value, one step
// earlier as either value. A source flop changes at most once per two steps (one edge
// per clock period), so per bus at most the bits of one source cycle are uncertain at an
// edge: one bit of a gray pointer.
module nj_tech_sync #(
    parameter int unsigned Stages = 2,
    parameter logic ResetValue = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic d_i,
    output logic q_o
);

  if (Stages < 2) begin : gen_stages_check
    $error("nj_tech_sync: at least two stages are required");
  end

  logic [Stages-1:0] sync_q;
  logic              first_d;

  // d_i, or its value one step earlier by a free choice: the same unless d_i just changed.
  nj_formal_meta_sample u_meta (
      .d_i(d_i),
      .q_o(first_d)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_sync
    if (!rst_ni) begin
      sync_q <= {Stages{ResetValue}};
    end else begin
      sync_q <= {sync_q[Stages-2:0], first_d};
    end
  end

  assign q_o = sync_q[Stages-1];

endmodule
