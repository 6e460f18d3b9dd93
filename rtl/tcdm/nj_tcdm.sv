// nj_tcdm: tightly coupled data memory: crossbar from every TCDM port to Cfg.TcdmBanks
// word-interleaved banks of Cfg.TcdmBankWords x 72 bits with SECDED, plus the reliability
// logic shared by the banks (nj_tcdm_ctrl: memory initialization, MBIST port, scrub step
// timer, error-injection state, sweep tracking) and the ECC event report.
//
// Port protocol of the interfaces chapter: grant in the cycle of the request, response
// valid exactly two cycles after the grant, never back-pressured. Addresses at or beyond
// Cfg.TcdmBytes are granted at once and answered with err. Nothing is granted until the
// initialization after init_rst_ni (power-on reset only) has written every row (Words
// cycles), nor while the MBIST port is enabled. port_src_i gives each port's master class
// for the ECC log; it is sampled with the grant. The LR/SC reservation clears of all banks
// are ORed here and fed back to every bank in the same cycle (s1). ecc_o and status_o leave
// registers; MBIST latency: see nj_tcdm_ctrl.
module nj_tcdm #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    localparam int unsigned NumPorts = nj_cfg_pkg::tcdm_ports(Cfg),
    localparam int unsigned NumBanks = Cfg.TcdmBanks,
    localparam int unsigned RowWidth = $clog2(Cfg.TcdmBankWords)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,       // cluster reset (ndmreset too)
    input  logic                                  init_rst_ni,  // power-on reset only
    // Master ports
    input  logic                 [NumPorts-1:0]   port_req_valid_i,
    input  nj_pkg::nj_tcdm_req_t [NumPorts-1:0]   port_req_i,
    input  nj_pkg::nj_tcdm_src_e [NumPorts-1:0]   port_src_i,
    output logic                 [NumPorts-1:0]   port_gnt_o,
    output nj_pkg::nj_tcdm_rsp_t [NumPorts-1:0]   port_rsp_o,
    // Control block: register values in, state and ECC events out
    input  nj_pkg::nj_tcdm_cfg_t                  cfg_i,
    output nj_pkg::nj_tcdm_status_t               status_o,
    output nj_pkg::nj_tcdm_ecc_evt_t              ecc_o,
    // MBIST port (mbist_en_i already qualified by test mode)
    input  logic                                  mbist_en_i,
    input  logic                                  mbist_req_i,
    input  logic                                  mbist_we_i,
    input  logic [nj_pkg::TcdmBankIdxWidth-1:0]   mbist_bank_i,
    input  logic [    nj_pkg::TcdmRowWidth-1:0]   mbist_row_i,
    input  logic [   nj_pkg::TcdmCodeWidth-1:0]   mbist_wdata_i,
    output logic [   nj_pkg::TcdmCodeWidth-1:0]   mbist_rdata_o,
    output logic                                  mbist_rvalid_o
);

  import nj_pkg::*;

  localparam int unsigned NumHarts = Cfg.NumHarts;
  localparam int unsigned NumWords = Cfg.TcdmBytes / 8;
  localparam int unsigned PortIdxWidth = $clog2(NumPorts);

  if (!nj_cfg_pkg::cfg_check(Cfg)) begin : gen_cfg_check
    $error("nj_tcdm: invalid configuration");
  end
  if (RowWidth > TcdmRowWidth) begin : gen_row_check
    $error("nj_tcdm: bank rows exceed the MBIST row field");
  end

  logic                 [NumBanks-1:0] bank_req_valid;
  nj_tcdm_req_t         [NumBanks-1:0] bank_req;
  logic [NumBanks-1:0][PortIdxWidth-1:0] bank_port;
  nj_tcdm_src_e         [NumBanks-1:0] bank_src;
  logic                 [NumBanks-1:0] bank_busy;
  nj_tcdm_rsp_t         [NumBanks-1:0] bank_rsp;
  logic [NumBanks-1:0][NumHarts-1:0]   bank_res_clear;
  logic [NumHarts-1:0]                 res_clear;

  logic                                hold;
  logic                                init;
  logic [RowWidth-1:0]                 init_row;
  logic                                mbist_en;
  logic [NumBanks-1:0]                 mbist_req;
  logic                                mbist_we;
  logic [RowWidth-1:0]                 mbist_row;
  logic [TcdmCodeWidth-1:0]            mbist_wdata;
  logic [NumBanks-1:0][TcdmCodeWidth-1:0] mbist_rdata;
  logic                                scrub_step;
  logic [NumBanks-1:0]                 sweep_wrap;
  logic [NumBanks-1:0]                 repair;
  logic [NumBanks-1:0]                 inj_en;
  logic [NumBanks-1:0]                 inj_used;

  logic [NumBanks-1:0]                 ecc_corr;
  logic [NumBanks-1:0]                 ecc_uncorr;
  logic [NumBanks-1:0][RowWidth-1:0]   ecc_row;
  logic [NumBanks-1:0][7:0]            ecc_syndrome;
  nj_tcdm_src_e         [NumBanks-1:0] ecc_src;

  nj_tcdm_ctrl #(
      .NumBanks(NumBanks),
      .Words   (Cfg.TcdmBankWords)
  ) u_ctrl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_rst_ni   (init_rst_ni),
      .cfg_i         (cfg_i),
      .status_o      (status_o),
      .hold_o        (hold),
      .init_o        (init),
      .init_row_o    (init_row),
      .scrub_step_o  (scrub_step),
      .sweep_wrap_i  (sweep_wrap),
      .repair_i      (repair),
      .inj_en_o      (inj_en),
      .inj_used_i    (inj_used),
      .mbist_en_i    (mbist_en_i),
      .mbist_req_i   (mbist_req_i),
      .mbist_we_i    (mbist_we_i),
      .mbist_bank_i  (mbist_bank_i),
      .mbist_row_i   (mbist_row_i),
      .mbist_wdata_i (mbist_wdata_i),
      .mbist_rdata_o (mbist_rdata_o),
      .mbist_rvalid_o(mbist_rvalid_o),
      .bank_mbist_en_o   (mbist_en),
      .bank_mbist_req_o  (mbist_req),
      .bank_mbist_we_o   (mbist_we),
      .bank_mbist_row_o  (mbist_row),
      .bank_mbist_wdata_o(mbist_wdata),
      .bank_mbist_rdata_i(mbist_rdata)
  );

  nj_tcdm_xbar #(
      .NumPorts(NumPorts),
      .NumBanks(NumBanks),
      .NumWords(NumWords)
  ) u_xbar (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hold_i          (hold),
      .port_req_valid_i(port_req_valid_i),
      .port_req_i      (port_req_i),
      .port_gnt_o      (port_gnt_o),
      .port_rsp_o      (port_rsp_o),
      .bank_req_valid_o(bank_req_valid),
      .bank_req_o      (bank_req),
      .bank_port_o     (bank_port),
      .bank_busy_i     (bank_busy),
      .bank_rsp_i      (bank_rsp)
  );

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    // Master class of the granted port, beside the crossbar's request mux.
    assign bank_src[b] = port_src_i[bank_port[b]];

    nj_tcdm_bank #(
        .NumBanks(NumBanks),
        .Words   (Cfg.TcdmBankWords),
        .NumHarts(NumHarts)
    ) u_bank (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .req_valid_i   (bank_req_valid[b]),
        .req_i         (bank_req[b]),
        .req_src_i     (bank_src[b]),
        .busy_o        (bank_busy[b]),
        .rsp_o         (bank_rsp[b]),
        .res_clear_o   (bank_res_clear[b]),
        .res_clear_i   (res_clear),
        .init_i        (init),
        .init_row_i    (init_row),
        .mbist_en_i    (mbist_en),
        .mbist_req_i   (mbist_req[b]),
        .mbist_we_i    (mbist_we),
        .mbist_row_i   (mbist_row),
        .mbist_wdata_i (mbist_wdata),
        .mbist_rdata_o (mbist_rdata[b]),
        .scrub_enable_i(cfg_i.scrub_enable),
        .scrub_step_i  (scrub_step),
        .scrub_wait_i  (cfg_i.scrub_wait),
        .sweep_wrap_o  (sweep_wrap[b]),
        .repair_o      (repair[b]),
        .inj_en_i      (inj_en[b]),
        .inj_mask_i    (cfg_i.inj_mask),
        .inj_used_o    (inj_used[b]),
        .ecc_corr_o    (ecc_corr[b]),
        .ecc_uncorr_o  (ecc_uncorr[b]),
        .ecc_addr_o    (ecc_row[b]),
        .ecc_syndrome_o(ecc_syndrome[b]),
        .ecc_src_o     (ecc_src[b])
    );
  end

  nj_tcdm_ecc_report #(
      .NumBanks(NumBanks),
      .RowWidth(RowWidth)
  ) u_ecc_report (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .corr_i    (ecc_corr),
      .uncorr_i  (ecc_uncorr),
      .row_i     (ecc_row),
      .syndrome_i(ecc_syndrome),
      .src_i     (ecc_src),
      .ecc_o     (ecc_o)
  );

  // An LR or SC of a hart in any bank clears that hart's reservation in every bank.
  always_comb begin : proc_res_clear
    res_clear = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      res_clear = res_clear | bank_res_clear[b];
    end
  end

endmodule
