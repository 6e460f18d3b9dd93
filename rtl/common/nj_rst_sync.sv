// nj_rst_sync: reset synchronizer, asynchronous assertion and synchronous deassertion.
//
// rst_no follows rst_ni low at once and rises two clk_i edges after rst_ni rises. In test
// mode (test_en_i) the synchronizer is bypassed so the reset is directly controllable.
module nj_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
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
      .d_i   (1'b1),
      .q_o   (rst_sync_n)
  );

  assign rst_no = test_en_i ? rst_ni : rst_sync_n;

endmodule
