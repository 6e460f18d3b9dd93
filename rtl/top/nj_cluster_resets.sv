// nj_cluster_resets: the cluster's reset tree, two resets per clock domain.
//
// rst_no and soc_rst_no are the power-on resets of the cluster (clk_i) and SoC (soc_clk_i)
// domains: they reset the debug module, its DMI crossing, the TCDM's memory initialization
// and the SoC-face drains. sys_rst_no and soc_sys_rst_no are the system resets: power-on
// reset or a request, and reset everything else. Request: the debug module's ndmreset_i
// or the hold, a SoC-domain register (power-on reset) set while soc_sys_rst_no is asserted
// and drain_busy_i is high (the SoC-face drains still have transactions open at the SoC).
// The SoC domain takes ndmreset_i and the hold; the cluster domain takes ndmreset_i and
// the hold through a two-flop synchronizer (sys_rst_held_o, for ndmresetpending). Every
// output is driven by an nj_rst_sync flop chain: asserted asynchronously by the power-on
// reset, and synchronously, two cycles of its domain after the request rises; released
// two cycles of its domain after the request ends. So the system resets release only after
// the SoC has answered every transaction accepted at the faces. The hold rises one SoC
// cycle after soc_sys_rst_no asserts: ndmreset_i must stay 1 for at least three SoC cycles
// and six cluster cycles (DMI writes are further apart). test_mode_i bypasses the
// synchronizers (scan).
module nj_cluster_resets (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic soc_clk_i,
    input  logic soc_rst_ni,
    input  logic test_mode_i,
    input  logic ndmreset_i,
    // SoC domain: the SoC-face drains have transactions open
    input  logic drain_busy_i,
    output logic rst_no,
    output logic soc_rst_no,
    output logic sys_rst_no,
    output logic soc_sys_rst_no,
    // cluster domain: the release is held for the drains
    output logic sys_rst_held_o
);

  logic soc_hold_q;
  logic hold_sync;

  nj_rst_sync u_rst_sync (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (1'b0),
      .test_en_i(test_mode_i),
      .rst_no   (rst_no)
  );

  nj_rst_sync u_soc_rst_sync (
      .clk_i    (soc_clk_i),
      .rst_ni   (soc_rst_ni),
      .req_i    (1'b0),
      .test_en_i(test_mode_i),
      .rst_no   (soc_rst_no)
  );

  // drain_busy_i is low unless soc_sys_rst_no is asserted (the drains' drain mode).
  always_ff @(posedge soc_clk_i or negedge soc_rst_no) begin : proc_hold_reg
    if (!soc_rst_no) begin
      soc_hold_q <= 1'b0;
    end else begin
      soc_hold_q <= drain_busy_i;
    end
  end

  nj_tech_sync #(
      .Stages    (2),
      .ResetValue(1'b0)
  ) u_hold_sync (
      .clk_i (clk_i),
      .rst_ni(rst_no),
      .d_i   (soc_hold_q),
      .q_o   (hold_sync)
  );

  nj_rst_sync u_sys_rst_sync (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ndmreset_i || hold_sync),
      .test_en_i(test_mode_i),
      .rst_no   (sys_rst_no)
  );

  nj_rst_sync u_soc_sys_rst_sync (
      .clk_i    (soc_clk_i),
      .rst_ni   (soc_rst_ni),
      .req_i    (ndmreset_i || soc_hold_q),
      .test_en_i(test_mode_i),
      .rst_no   (soc_sys_rst_no)
  );

  assign sys_rst_held_o = hold_sync;

endmodule
