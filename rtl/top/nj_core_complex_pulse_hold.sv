// nj_core_complex_pulse_hold: carries pulses from ungated logic into the gated core.
//
// The integer core's clock may be gated (WFI, park) while the FP subsystem returns credits
// and completes FP memory operations; a pulse in a gated cycle would be lost. Pulses are
// counted here and delivered one per cycle in cycles where the core's clock enable is high
// (a delivered pulse is sampled by the core's next enabled edge). A pulse that arrives in
// an enabled cycle with nothing held passes through in the same cycle. Latency: zero when
// the clock runs.
module nj_core_complex_pulse_hold #(
    parameter int unsigned MaxCount = 15,
    localparam int unsigned CntWidth = $clog2(MaxCount + 1)
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic pulse_i,
    input  logic en_i,
    output logic pulse_o,
    output logic overflow_o
);

  logic [CntWidth-1:0] cnt_q;
  logic [CntWidth-1:0] cnt_d;

  assign pulse_o = en_i && (pulse_i || (cnt_q != '0));

  always_comb begin : proc_cnt_next
    cnt_d = cnt_q + CntWidth'(pulse_i) - CntWidth'(pulse_o);
  end

  assign overflow_o = pulse_i && !pulse_o && (cnt_q == CntWidth'(MaxCount));

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_cnt_reg
    if (!rst_ni) begin
      cnt_q <= '0;
    end else begin
      cnt_q <= cnt_d;
    end
  end

endmodule
