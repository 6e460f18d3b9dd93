// nj_cluster_resets: the cluster's reset tree and the reset sequence after ndmreset.
//
// rst_no, soc_rst_no: power-on resets of the cluster (clk_i) and SoC (soc_clk_i) domains
// (debug module, DMI crossing, TCDM memory initialization, SoC-face drains). sys_rst_no,
// soc_sys_rst_no: system resets (power-on reset or the sequence below), everything else.
// Each output is an nj_rst_sync flop chain: asserted asynchronously by the power-on reset,
// synchronously two cycles of its domain after its request rises, released two cycles
// after it ends. Sequence (every request a register, every crossing an nj_tech_sync):
//   1. ndmreset_i sets cl_req_q (cluster), held until the SoC domain has seen it (soc_ack).
//   2. The SoC domain sets soc_req_q: soc_drain_o rises (the faces drain) before either side
//      of a bridge resets. soc_req_q stays while cl_req_q is seen, until the SoC system
//      reset has been requested, and while a face has something open (face_open_i).
//   3. soc_ack (soc_req_q seen in clk_i) requests the cluster system reset.
//   4. The cluster reset seen asserted in soc_clk_i requests the SoC system reset, held
//      while soc_req_q: the SoC side of the bridges resets after the cluster side.
// Release: soc_req_q falls once the SoC has answered everything at the faces; the SoC reset
// releases two SoC cycles later (soc_drain_o falls with it), the cluster reset two cluster
// cycles after soc_ack falls. No minimum width of ndmreset_i. sys_rst_held_o (cluster) is
// high from the cycle after ndmreset_i until soc_ack falls; soc_face_hold_o is soc_req_q.
// test_mode_i bypasses the reset synchronizers (scan).
module nj_cluster_resets (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic soc_clk_i,
    input  logic soc_rst_ni,
    input  logic test_mode_i,
    // cluster domain: the debug module's reset request (a register)
    input  logic ndmreset_i,
    // SoC domain: a SoC-face drain has something open or owed (from its registers)
    input  logic face_open_i,
    // resets
    output logic rst_no,
    output logic soc_rst_no,
    output logic sys_rst_no,
    output logic soc_sys_rst_no,
    // SoC domain: the faces' drain mode, and the sequence's SoC request (QACTIVE)
    output logic soc_drain_o,
    output logic soc_face_hold_o,
    // cluster domain: the system reset is requested or held (ndmresetpending, not quiet)
    output logic sys_rst_held_o
);

  logic cl_req_q;
  logic cl_req_d;
  logic soc_ack;
  logic sys_rst_held_q;
  logic cl_req_sync;
  logic cl_rst_seen;
  logic soc_req_q;
  logic soc_req_d;
  logic soc_sys_req_q;
  logic soc_sys_req_d;
  logic soc_req_dly_q;
  logic soc_drain_q;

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

  // ---------------------------------------------------------------------------------------
  // Cluster domain: the request, held until acknowledged, whatever the width of ndmreset_i.
  // ---------------------------------------------------------------------------------------
  assign cl_req_d = ndmreset_i || (cl_req_q && !soc_ack);

  always_ff @(posedge clk_i or negedge rst_no) begin : proc_cl_regs
    if (!rst_no) begin
      cl_req_q       <= 1'b0;
      sys_rst_held_q <= 1'b0;
    end else begin
      cl_req_q       <= cl_req_d;
      sys_rst_held_q <= cl_req_d || soc_ack;
    end
  end

  nj_tech_sync #(
      .Stages    (2),
      .ResetValue(1'b0)
  ) u_soc_ack_sync (
      .clk_i (clk_i),
      .rst_ni(rst_no),
      .d_i   (soc_req_q),
      .q_o   (soc_ack)
  );

  nj_rst_sync u_sys_rst_sync (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (soc_ack),
      .test_en_i(test_mode_i),
      .rst_no   (sys_rst_no)
  );

  // ---------------------------------------------------------------------------------------
  // SoC domain: drain request, SoC system reset request, drain mode.
  // ---------------------------------------------------------------------------------------
  nj_tech_sync #(
      .Stages    (2),
      .ResetValue(1'b0)
  ) u_cl_req_sync (
      .clk_i (soc_clk_i),
      .rst_ni(soc_rst_no),
      .d_i   (cl_req_q),
      .q_o   (cl_req_sync)
  );

  // The cluster system reset (a synchronizer flop of clk_i) seen asserted.
  nj_tech_sync #(
      .Stages    (2),
      .ResetValue(1'b1)
  ) u_cl_rst_sync (
      .clk_i (soc_clk_i),
      .rst_ni(soc_rst_no),
      .d_i   (!sys_rst_no),
      .q_o   (cl_rst_seen)
  );

  // soc_req_q stays until the SoC system reset is requested, so that a short request
  // still resets the SoC side of the bridges after their cluster side.
  assign soc_req_d = cl_req_sync || (soc_req_q && (face_open_i || !soc_sys_req_q));
  assign soc_sys_req_d = soc_req_d && (soc_sys_req_q || cl_rst_seen);

  // Drain mode covers soc_req_q and the SoC system reset, which follows soc_sys_req_q (a
  // subset of soc_req_q) by two cycles: soc_req_q now or in one of the two cycles before.
  // It is reset to 1 with the power-on reset, which also asserts the SoC system reset.
  always_ff @(posedge soc_clk_i or negedge soc_rst_no) begin : proc_soc_regs
    if (!soc_rst_no) begin
      soc_req_q     <= 1'b0;
      soc_sys_req_q <= 1'b0;
      soc_req_dly_q <= 1'b0;
      soc_drain_q   <= 1'b1;
    end else begin
      soc_req_q     <= soc_req_d;
      soc_sys_req_q <= soc_sys_req_d;
      soc_req_dly_q <= soc_req_q;
      soc_drain_q   <= soc_req_d || soc_req_q || soc_req_dly_q;
    end
  end

  nj_rst_sync u_soc_sys_rst_sync (
      .clk_i    (soc_clk_i),
      .rst_ni   (soc_rst_ni),
      .req_i    (soc_sys_req_q),
      .test_en_i(test_mode_i),
      .rst_no   (soc_sys_rst_no)
  );

  assign soc_drain_o     = soc_drain_q;
  assign soc_face_hold_o = soc_req_q;
  assign sys_rst_held_o  = sys_rst_held_q;

endmodule
