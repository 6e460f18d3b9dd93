// nj_tcdm: tightly coupled data memory: crossbar from every TCDM port to Cfg.TcdmBanks
// word-interleaved banks of Cfg.TcdmBankWords x 72 bits with SECDED.
//
// Port protocol of the interfaces chapter: grant in the cycle of the request, response
// valid exactly two cycles after the grant, never back-pressured. Addresses at or beyond
// Cfg.TcdmBytes are granted at once and answered with err. The LR/SC reservation clears of
// all banks are ORed here and fed back to every bank in the same cycle (s1). ECC event
// outputs per bank leave registers one cycle after the response of the failing read.
module nj_tcdm #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    localparam int unsigned NumPorts = nj_cfg_pkg::tcdm_ports(Cfg),
    localparam int unsigned NumBanks = Cfg.TcdmBanks,
    localparam int unsigned RowWidth = $clog2(Cfg.TcdmBankWords)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Master ports
    input  logic                 [NumPorts-1:0]   port_req_valid_i,
    input  nj_pkg::nj_tcdm_req_t [NumPorts-1:0]   port_req_i,
    output logic                 [NumPorts-1:0]   port_gnt_o,
    output nj_pkg::nj_tcdm_rsp_t [NumPorts-1:0]   port_rsp_o,
    // ECC events per bank
    output logic                 [NumBanks-1:0]   ecc_corr_o,
    output logic                 [NumBanks-1:0]   ecc_uncorr_o,
    output logic [NumBanks-1:0][RowWidth-1:0]     ecc_addr_o,
    output logic [NumBanks-1:0][         7:0]     ecc_syndrome_o
);

  import nj_pkg::*;

  localparam int unsigned NumHarts = Cfg.NumHarts;
  localparam int unsigned NumWords = Cfg.TcdmBytes / 8;

  if (!nj_cfg_pkg::cfg_check(Cfg)) begin : gen_cfg_check
    $error("nj_tcdm: invalid configuration");
  end

  logic                 [NumBanks-1:0] bank_req_valid;
  nj_tcdm_req_t         [NumBanks-1:0] bank_req;
  logic                 [NumBanks-1:0] bank_busy;
  nj_tcdm_rsp_t         [NumBanks-1:0] bank_rsp;
  logic [NumBanks-1:0][NumHarts-1:0]   bank_res_clear;
  logic [NumHarts-1:0]                 res_clear;

  nj_tcdm_xbar #(
      .NumPorts(NumPorts),
      .NumBanks(NumBanks),
      .NumWords(NumWords)
  ) u_xbar (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .port_req_valid_i(port_req_valid_i),
      .port_req_i      (port_req_i),
      .port_gnt_o      (port_gnt_o),
      .port_rsp_o      (port_rsp_o),
      .bank_req_valid_o(bank_req_valid),
      .bank_req_o      (bank_req),
      .bank_busy_i     (bank_busy),
      .bank_rsp_i      (bank_rsp)
  );

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    nj_tcdm_bank #(
        .NumBanks(NumBanks),
        .Words   (Cfg.TcdmBankWords),
        .NumHarts(NumHarts)
    ) u_bank (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .req_valid_i   (bank_req_valid[b]),
        .req_i         (bank_req[b]),
        .busy_o        (bank_busy[b]),
        .rsp_o         (bank_rsp[b]),
        .res_clear_o   (bank_res_clear[b]),
        .res_clear_i   (res_clear),
        .ecc_corr_o    (ecc_corr_o[b]),
        .ecc_uncorr_o  (ecc_uncorr_o[b]),
        .ecc_addr_o    (ecc_addr_o[b]),
        .ecc_syndrome_o(ecc_syndrome_o[b])
    );
  end

  // An LR or SC of a hart in any bank clears that hart's reservation in every bank.
  always_comb begin : proc_res_clear
    res_clear = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      res_clear = res_clear | bank_res_clear[b];
    end
  end

endmodule
