// nj_fpu_denorm: denormalization of an unrounded result below the normal range.
//
// Input: biased exponent exp_i (signed, may be zero or negative) of the leading bit of
// sig_i, followed by the round and guard bits and a sticky bit. When exp_i < 1 the value
// is shifted right by 1 - exp_i (bits shifted out fold into sticky_o) and placed at
// exponent 1, the form nj_fpu_round expects for subnormal results; otherwise it passes
// unchanged. Combinational, latency 0.
module nj_fpu_denorm #(
    parameter int unsigned SigBits = 24,
    parameter int unsigned ExpWidth = 10
) (
    input  logic signed [ExpWidth-1:0] exp_i,
    input  logic        [ SigBits-1:0] sig_i,
    input  logic                       round_i,
    input  logic                       guard_i,
    input  logic                       sticky_i,
    output logic        [ExpWidth-1:0] exp_o,
    output logic        [ SigBits-1:0] sig_o,
    output logic                       round_o,
    output logic                       guard_o,
    output logic                       sticky_o
);

  localparam int unsigned VecBits = SigBits + 2;
  localparam int unsigned ShiftBits = $clog2(VecBits + 1);

  logic [ShiftBits-1:0] shift;
  logic [2*VecBits-1:0] shifted;

  always_comb begin : proc_shift_amount
    logic signed [ExpWidth:0] amount;
    amount = (ExpWidth + 1)'(1) - (ExpWidth + 1)'(exp_i);
    if (exp_i >= 1) begin
      shift = '0;
    end else if (amount > $signed((ExpWidth + 1)'(VecBits))) begin
      shift = ShiftBits'(VecBits);
    end else begin
      shift = ShiftBits'(amount);
    end
  end

  assign shifted = {sig_i, round_i, guard_i, {VecBits{1'b0}}} >> shift;

  always_comb begin : proc_out
    exp_o = (exp_i >= 1) ? exp_i : ExpWidth'(1);
    {sig_o, round_o, guard_o} = shifted[2*VecBits-1:VecBits];
    sticky_o = sticky_i || (|shifted[VecBits-1:0]);
  end

endmodule
