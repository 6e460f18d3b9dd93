// nj_tech_sync: synchronizer flop chain for one level signal.
//
// Stages flops in series on clk_i, reset to ResetValue. In a technology mapping this is
// where a dedicated synchronizer cell goes; ASAP7 has none, so its flops are used. The
// synthesis hook keeps each instance as a module of its own with its flops marked keep (no
// retiming, merging or logic between the stages), the layout hook marks the nets between
// its cells dont_touch, and the SDCs bound every stage-to-stage path to 200 ps; the
// scripts find the flops by their name, sync_q (integration guide, synchronizers).
// Latency Stages cycles.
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

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_sync
    if (!rst_ni) begin
      sync_q <= {Stages{ResetValue}};
    end else begin
      sync_q <= {sync_q[Stages-2:0], d_i};
    end
  end

  assign q_o = sync_q[Stages-1];

endmodule
