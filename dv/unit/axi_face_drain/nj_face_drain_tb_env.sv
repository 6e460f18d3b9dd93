// nj_face_drain_tb_env: one parameter set of the nj_axi_face_drain bench: the unit, the
// manager model on its m_ side (reset by the system reset, as the bridge's SoC side), the
// subordinate model on its s_ side (reset by the power-on reset only, as the SoC), the
// checker, the held system reset model and the test. done_o rises at the end of an active
// run; an inactive set stays in power-on reset.
`timescale 1ns / 1ps
module nj_face_drain_tb_env #(
    parameter string       Name = "narrow",
    parameter int unsigned AxWidth = 48,
    parameter int unsigned DataWidth = 64,
    parameter int unsigned BWidth = 26,
    parameter int unsigned MaxOpen = 8,
    parameter int unsigned MaxWrOpen = 4
) (
    input  logic clk_i,
    input  logic active_i,
    output logic done_o
);
  import nj_face_drain_tb_pkg::*;

  localparam int unsigned RWidth = DataWidth + RMetaBits;
  localparam int unsigned StrbWidth = DataWidth / 8;

  logic                 por_n;
  logic                 ndm_req;
  logic                 sys_rst_n;
  logic                 busy;
  logic [EpochBits-1:0] epoch;
  logic                 enable;
  mgr_knobs_t           mgr_knobs;
  sub_knobs_t           sub_knobs;
  logic                 mgr_idle;
  logic                 sub_idle;
  logic                 run_end;

  // manager side
  logic                 m_aw_valid;
  logic                 m_aw_ready;
  logic [AxWidth-1:0]   m_aw;
  logic [7:0]           m_aw_len;
  logic                 m_w_valid;
  logic                 m_w_ready;
  logic [DataWidth-1:0] m_w_data;
  logic [StrbWidth-1:0] m_w_strb;
  logic                 m_w_last;
  logic                 m_b_valid;
  logic                 m_b_ready;
  logic [BWidth-1:0]    m_b;
  logic                 m_ar_valid;
  logic                 m_ar_ready;
  logic [AxWidth-1:0]   m_ar;
  logic                 m_r_valid;
  logic                 m_r_ready;
  logic [RWidth-1:0]    m_r;
  logic                 m_r_last;
  // SoC side
  logic                 s_aw_valid;
  logic                 s_aw_ready;
  logic [AxWidth-1:0]   s_aw;
  logic [7:0]           s_aw_len;
  logic                 s_w_valid;
  logic                 s_w_ready;
  logic [DataWidth-1:0] s_w_data;
  logic [StrbWidth-1:0] s_w_strb;
  logic                 s_w_last;
  logic                 s_b_valid;
  logic                 s_b_ready;
  logic [BWidth-1:0]    s_b;
  logic                 s_ar_valid;
  logic                 s_ar_ready;
  logic [AxWidth-1:0]   s_ar;
  logic                 s_r_valid;
  logic                 s_r_ready;
  logic [RWidth-1:0]    s_r;
  logic                 s_r_last;

  nj_axi_face_drain #(
      .AxWidth  (AxWidth),
      .DataWidth(DataWidth),
      .BWidth   (BWidth),
      .RWidth   (RWidth),
      .MaxOpen  (MaxOpen),
      .MaxWrOpen(MaxWrOpen)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (por_n),
      .drain_i     (!sys_rst_n),
      .m_aw_valid_i(m_aw_valid),
      .m_aw_ready_o(m_aw_ready),
      .m_aw_i      (m_aw),
      .m_aw_len_i  (m_aw_len),
      .m_w_valid_i (m_w_valid),
      .m_w_ready_o (m_w_ready),
      .m_w_data_i  (m_w_data),
      .m_w_strb_i  (m_w_strb),
      .m_w_last_i  (m_w_last),
      .m_b_valid_o (m_b_valid),
      .m_b_ready_i (m_b_ready),
      .m_b_o       (m_b),
      .m_ar_valid_i(m_ar_valid),
      .m_ar_ready_o(m_ar_ready),
      .m_ar_i      (m_ar),
      .m_r_valid_o (m_r_valid),
      .m_r_ready_i (m_r_ready),
      .m_r_o       (m_r),
      .m_r_last_o  (m_r_last),
      .s_aw_valid_o(s_aw_valid),
      .s_aw_ready_i(s_aw_ready),
      .s_aw_o      (s_aw),
      .s_aw_len_o  (s_aw_len),
      .s_w_valid_o (s_w_valid),
      .s_w_ready_i (s_w_ready),
      .s_w_data_o  (s_w_data),
      .s_w_strb_o  (s_w_strb),
      .s_w_last_o  (s_w_last),
      .s_b_valid_i (s_b_valid),
      .s_b_ready_o (s_b_ready),
      .s_b_i       (s_b),
      .s_ar_valid_o(s_ar_valid),
      .s_ar_ready_i(s_ar_ready),
      .s_ar_o      (s_ar),
      .s_r_valid_i (s_r_valid),
      .s_r_ready_o (s_r_ready),
      .s_r_i       (s_r),
      .s_r_last_i  (s_r_last),
      .open_o      (),
      .busy_o      (busy)
  );

  nj_face_drain_tb_mgr #(
      .AxWidth  (AxWidth),
      .DataWidth(DataWidth),
      .BWidth   (BWidth),
      .RWidth   (RWidth),
      .MaxOpen  (MaxOpen)
  ) u_mgr (
      .clk_i     (clk_i),
      .rst_ni    (sys_rst_n),
      .enable_i  (enable),
      .epoch_i   (epoch),
      .knobs_i   (mgr_knobs),
      .idle_o    (mgr_idle),
      .aw_valid_o(m_aw_valid),
      .aw_ready_i(m_aw_ready),
      .aw_o      (m_aw),
      .aw_len_o  (m_aw_len),
      .w_valid_o (m_w_valid),
      .w_ready_i (m_w_ready),
      .w_data_o  (m_w_data),
      .w_strb_o  (m_w_strb),
      .w_last_o  (m_w_last),
      .b_valid_i (m_b_valid),
      .b_ready_o (m_b_ready),
      .b_i       (m_b),
      .ar_valid_o(m_ar_valid),
      .ar_ready_i(m_ar_ready),
      .ar_o      (m_ar),
      .r_valid_i (m_r_valid),
      .r_ready_o (m_r_ready),
      .r_i       (m_r),
      .r_last_i  (m_r_last)
  );

  nj_face_drain_tb_sub #(
      .AxWidth  (AxWidth),
      .DataWidth(DataWidth),
      .BWidth   (BWidth),
      .RWidth   (RWidth)
  ) u_sub (
      .clk_i     (clk_i),
      .rst_ni    (por_n),
      .knobs_i   (sub_knobs),
      .idle_o    (sub_idle),
      .aw_valid_i(s_aw_valid),
      .aw_ready_o(s_aw_ready),
      .aw_i      (s_aw),
      .aw_len_i  (s_aw_len),
      .w_valid_i (s_w_valid),
      .w_ready_o (s_w_ready),
      .w_data_i  (s_w_data),
      .w_strb_i  (s_w_strb),
      .w_last_i  (s_w_last),
      .b_valid_o (s_b_valid),
      .b_ready_i (s_b_ready),
      .b_o       (s_b),
      .ar_valid_i(s_ar_valid),
      .ar_ready_o(s_ar_ready),
      .ar_i      (s_ar),
      .r_valid_o (s_r_valid),
      .r_ready_i (s_r_ready),
      .r_o       (s_r),
      .r_last_o  (s_r_last)
  );

  nj_face_drain_tb_chk #(
      .AxWidth  (AxWidth),
      .DataWidth(DataWidth),
      .BWidth   (BWidth),
      .RWidth   (RWidth),
      .MaxWrOpen(MaxWrOpen)
  ) u_chk (
      .clk_i        (clk_i),
      .rst_ni       (por_n),
      .sys_rst_ni   (sys_rst_n),
      .m_aw_valid_i (m_aw_valid),
      .m_aw_ready_i (m_aw_ready),
      .m_aw_i       (m_aw),
      .m_aw_len_i   (m_aw_len),
      .m_w_valid_i  (m_w_valid),
      .m_w_ready_i  (m_w_ready),
      .m_w_data_i   (m_w_data),
      .m_w_strb_i   (m_w_strb),
      .m_w_last_i   (m_w_last),
      .m_b_valid_i  (m_b_valid),
      .m_b_ready_i  (m_b_ready),
      .m_b_i        (m_b),
      .m_ar_valid_i (m_ar_valid),
      .m_ar_ready_i (m_ar_ready),
      .m_ar_i       (m_ar),
      .m_r_valid_i  (m_r_valid),
      .m_r_ready_i  (m_r_ready),
      .m_r_i        (m_r),
      .m_r_last_i   (m_r_last),
      .s_aw_valid_i (s_aw_valid),
      .s_aw_ready_i (s_aw_ready),
      .s_aw_i       (s_aw),
      .s_aw_len_i   (s_aw_len),
      .s_w_valid_i  (s_w_valid),
      .s_w_ready_i  (s_w_ready),
      .s_w_data_i   (s_w_data),
      .s_w_strb_i   (s_w_strb),
      .s_w_last_i   (s_w_last),
      .s_b_valid_i  (s_b_valid),
      .s_b_ready_i  (s_b_ready),
      .s_b_i        (s_b),
      .s_ar_valid_i (s_ar_valid),
      .s_ar_ready_i (s_ar_ready),
      .s_ar_i       (s_ar),
      .s_r_valid_i  (s_r_valid),
      .s_r_ready_i  (s_r_ready),
      .s_r_i        (s_r),
      .s_r_last_i   (s_r_last),
      .busy_i       (busy),
      .mgr_waiting_i(m_aw_valid || m_w_valid || m_ar_valid),
      .end_i        (run_end)
  );

  nj_face_drain_tb_rst u_rst (
      .clk_i     (clk_i),
      .por_ni    (por_n),
      .ndm_req_i (ndm_req),
      .busy_i    (busy),
      .sys_rst_no(sys_rst_n)
  );

  nj_face_drain_tb_seq #(
      .Name     (Name),
      .DataWidth(DataWidth),
      .MaxWrOpen(MaxWrOpen),
      .MaxOpen  (MaxOpen)
  ) u_seq (
      .clk_i      (clk_i),
      .active_i   (active_i),
      .por_no     (por_n),
      .ndm_req_o  (ndm_req),
      .sys_rst_ni (sys_rst_n),
      .busy_i     (busy),
      .epoch_o    (epoch),
      .enable_o   (enable),
      .mgr_knobs_o(mgr_knobs),
      .sub_knobs_o(sub_knobs),
      .mgr_idle_i (mgr_idle),
      .sub_idle_i (sub_idle),
      .end_o      (run_end),
      .done_o     (done_o)
  );

endmodule
