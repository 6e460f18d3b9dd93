// nj_stream_credit_cnt: credit counter of a stream unit (read data credits, index credits).
//
// used_o counts the credits in use: take_i takes one (a request that needs room is loaded),
// give_i returns one (its room is freed or its dropped response arrived) and give_many_i
// returns several at once (a flush discarding buffered entries). take, give and give_many may
// all happen in one cycle. avail_o: a take is allowed in this cycle, used_o < Max; with
// GiveBypass set a give in the same cycle also counts (the read credit returns in the cycle
// of the pop, which makes four credits cover a four-cycle round trip); without it avail_o is
// a function of the register only (the index credit, whose give depends on the take's own
// cycle through the element pipeline). used_next_o is the value after this cycle.
// Underflow and overflow are protocol errors caught by the stream unit's bound checker.
module nj_stream_credit_cnt #(
    parameter int unsigned Max = 4,
    parameter bit GiveBypass = 1'b0,
    localparam int unsigned CntWidth = $clog2(Max + 1)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // credit events
    input  logic                take_i,
    input  logic                give_i,
    input  logic [CntWidth-1:0] give_many_i,
    // state
    output logic                avail_o,
    output logic [CntWidth-1:0] used_o,
    output logic [CntWidth-1:0] used_next_o
);

  if (Max < 1) begin : gen_max_check
    $error("nj_stream_credit_cnt: Max must be at least 1");
  end

  logic [CntWidth-1:0] used_q;
  logic [CntWidth-1:0] used_d;

  always_comb begin : proc_used_next
    used_d = used_q + CntWidth'(take_i) - CntWidth'(give_i) - give_many_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_used_reg
    if (!rst_ni) begin
      used_q <= '0;
    end else begin
      used_q <= used_d;
    end
  end

  if (GiveBypass) begin : gen_bypass
    assign avail_o = (used_q < CntWidth'(Max)) || give_i;
  end else begin : gen_no_bypass
    assign avail_o = (used_q < CntWidth'(Max));
  end

  assign used_o = used_q;
  assign used_next_o = used_d;

endmodule
