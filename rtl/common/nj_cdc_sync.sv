// nj_cdc_sync: two-flop synchronizers for independent level signals.
//
// Each bit of d_i crosses into the clk_i domain through its own nj_tech_sync; bits are
// not coherent with each other (use nj_cdc_handshake or nj_cdc_fifo for a bus). Latency
// two clk_i cycles. Reset value ResetValue.
module nj_cdc_sync #(
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  for (genvar b = 0; b < Width; b++) begin : gen_bit
    nj_tech_sync #(
        .Stages    (2),
        .ResetValue(ResetValue[b])
    ) u_sync (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   (d_i[b]),
        .q_o   (q_o[b])
    );
  end

endmodule
