// nj_ctrl_barrier: the hardware barrier's state.
//
// A participating hart's port pulses arrive_i[h] when the hart reads BARRIER; the hart is
// then in arrived_o. The barrier completes in the first cycle in which arrived_o is not
// empty and holds every participant (mask_i restricted to existing harts): release_o pulses
// for every arrived hart in that cycle, and at its end the episode count is incremented and
// arrived_o cleared. An arrival in the release cycle joins the next episode.
// Latency: an arrival pulse in cycle t is in arrived_o from t+1; the release that it
// completes is in t+1, the ports answer in t+2.
module nj_ctrl_barrier #(
    parameter int unsigned NumHarts = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [NumHarts-1:0] mask_i,          // participants (BARRIER_MASK)
    input  logic [NumHarts-1:0] arrive_i,        // pulse per joining hart
    output logic [NumHarts-1:0] arrived_o,       // waiting harts (BARRIER_STATUS)
    output logic [NumHarts-1:0] release_o,       // pulse per released hart
    output logic [31:0]         count_o,         // completed episodes (BARRIER)
    output logic [31:0]         count_next_o     // count after a release in this cycle
);

  if (NumHarts < 1 || NumHarts > nj_ctrl_pkg::MapHarts) begin : gen_check_num_harts
    $error("nj_ctrl_barrier: NumHarts must be 1 to 8");
  end

  logic [NumHarts-1:0] arrived_q;
  logic [NumHarts-1:0] arrived_d;
  logic [31:0] count_q;
  logic complete;

  always_comb begin
    complete = (arrived_q != '0) && ((mask_i & ~arrived_q) == '0);
    release_o = complete ? arrived_q : '0;
    arrived_d = (complete ? '0 : arrived_q) | arrive_i;
    count_next_o = count_q + 32'd1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
      count_q   <= '0;
    end else begin
      arrived_q <= arrived_d;
      if (complete) begin
        count_q <= count_next_o;
      end
    end
  end

  assign arrived_o = arrived_q;
  assign count_o   = count_q;

endmodule
