// nj_rst_sync: reset synchronizer, asynchronous assertion and synchronous deassertion, with
// a synchronous reset request.
//
// rst_no follows rst_ni low at once and rises two clk_i edges after rst_ni rises. req_i (a
// level from any clock domain, e.g. the debug module's ndmreset) asserts rst_no two clk_i
// edges after it rises and releases it two edges after it falls: it enters the synchronizer
// as data, so the reset net is driven by the last synchronizer flop in every case. In test
// mode (test_en_i) the synchronizer is bypassed so the reset is directly controllable.
module nj_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic req_i,
    input  logic test_en_i,
    output logic rst_no
);

  logic rst_sync_n;

  nj_tech_sync #(
      .Stages    (2),
      .ResetValue(1'b0)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (!req_i),
      .q_o   (rst_sync_n)
  );

  assign rst_no = test_en_i ? rst_ni : rst_sync_n;

endmodule
