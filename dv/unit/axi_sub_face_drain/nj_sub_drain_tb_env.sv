// nj_sub_drain_tb_env: one parameter set of the nj_axi_sub_face_drain bench: the unit, the
// SoC's manager on its soc_ side and the unit's checker (both on the power-on reset), the
// bridge-side subordinate model (on the bridge's reset from the reset-tree model), the
// reset-tree model driving drain_i, and the test. done_o rises at the end of an active
// run; an inactive set stays in power-on reset.
`timescale 1ns / 1ps
module nj_sub_drain_tb_env #(
    parameter string       Name = "dflt",
    parameter int unsigned IdWidth = 4,
    parameter int unsigned MaxRdOpen = 16,
    parameter int unsigned MaxWrOpen = 16
) (
    input  logic clk_i,
    input  logic active_i,
    output logic done_o
);
  import nj_sub_drain_tb_pkg::*;

  localparam int unsigned DrainBound = 30000;

  logic                por_n;
  logic                bridge_rst_n;
  logic                drain_req;
  logic                drain;
  logic                open;
  logic                busy;
  logic                enable;
  logic                mgr_idle;
  logic                sub_idle;
  logic                run_end;
  mgr_knobs_t          mgr_knobs;
  sub_knobs_t          sub_knobs;
  rst_knobs_t          rst_knobs;
  nj_pkg::nj_axi_req_t soc_req;
  nj_pkg::nj_axi_rsp_t soc_rsp;
  nj_pkg::nj_axi_req_t bridge_req;
  nj_pkg::nj_axi_rsp_t bridge_rsp;

  nj_axi_sub_face_drain #(
      .IdWidth  (IdWidth),
      .MaxRdOpen(MaxRdOpen),
      .MaxWrOpen(MaxWrOpen)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (por_n),
      .drain_i     (drain),
      .soc_req_i   (soc_req),
      .soc_rsp_o   (soc_rsp),
      .bridge_req_o(bridge_req),
      .bridge_rsp_i(bridge_rsp),
      .open_o      (open),
      .busy_o      (busy)
  );

  nj_sub_drain_tb_mgr #(
      .IdWidth(IdWidth),
      .MaxRd  (MaxRdOpen + 4),
      .MaxWr  (MaxWrOpen + 4)
  ) u_mgr (
      .clk_i   (clk_i),
      .rst_ni  (por_n),
      .enable_i(enable),
      .knobs_i (mgr_knobs),
      .idle_o  (mgr_idle),
      .req_o   (soc_req),
      .rsp_i   (soc_rsp)
  );

  nj_sub_drain_tb_sub u_sub (
      .clk_i  (clk_i),
      .rst_ni (bridge_rst_n),
      .drain_i(drain),
      .knobs_i(sub_knobs),
      .idle_o (sub_idle),
      .req_i  (bridge_req),
      .rsp_o  (bridge_rsp)
  );

  nj_sub_drain_tb_chk #(
      .IdWidth   (IdWidth),
      .MaxRdOpen (MaxRdOpen),
      .MaxWrOpen (MaxWrOpen),
      .DrainBound(DrainBound)
  ) u_chk (
      .clk_i       (clk_i),
      .rst_ni      (por_n),
      .drain_i     (drain),
      .soc_req_i   (soc_req),
      .soc_rsp_i   (soc_rsp),
      .bridge_req_i(bridge_req),
      .bridge_rsp_i(bridge_rsp),
      .open_i      (open),
      .busy_i      (busy),
      .end_i       (run_end)
  );

  nj_sub_drain_tb_rst u_rst (
      .clk_i        (clk_i),
      .por_ni       (por_n),
      .req_i        (drain_req),
      .knobs_i      (rst_knobs),
      .open_i       (open),
      .drain_o      (drain),
      .bridge_rst_no(bridge_rst_n)
  );

  nj_sub_drain_tb_seq #(
      .Name      (Name),
      .IdWidth   (IdWidth),
      .MaxRdOpen (MaxRdOpen),
      .MaxWrOpen (MaxWrOpen),
      .DrainBound(DrainBound)
  ) u_seq (
      .clk_i      (clk_i),
      .active_i   (active_i),
      .por_no     (por_n),
      .drain_req_o(drain_req),
      .rst_knobs_o(rst_knobs),
      .drain_i    (drain),
      .open_i     (open),
      .enable_o   (enable),
      .mgr_knobs_o(mgr_knobs),
      .sub_knobs_o(sub_knobs),
      .mgr_idle_i (mgr_idle),
      .sub_idle_i (sub_idle),
      .end_o      (run_end),
      .done_o     (done_o)
  );

endmodule
