// nj_tcdm_syn_top: synthesis and timing wrapper of the TCDM crossbar with one bank.
//
// The full edge_main crossbar (all ports, all banks' arbiters, request and response muxes)
// with bank 0 built as nj_tcdm_bank; the other banks' request, hold and response signals
// are ports of the wrapper, constrained like register boundaries in the SDC, so that the
// crossbar logic stays whole while only one bank's SRAM, SECDED and merge logic is built.
// Bank 0's s2 path (SRAM output register, correction, response mux) is the real one.
module nj_tcdm_syn_top #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    localparam int unsigned NumPorts = nj_cfg_pkg::tcdm_ports(Cfg),
    localparam int unsigned NumBanks = Cfg.TcdmBanks,
    localparam int unsigned NumHarts = Cfg.NumHarts,
    localparam int unsigned RowWidth = $clog2(Cfg.TcdmBankWords)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Master ports
    input  logic                 [NumPorts-1:0]   port_req_valid_i,
    input  nj_pkg::nj_tcdm_req_t [NumPorts-1:0]   port_req_i,
    output logic                 [NumPorts-1:0]   port_gnt_o,
    output nj_pkg::nj_tcdm_rsp_t [NumPorts-1:0]   port_rsp_o,
    // Banks 1 and up, outside the wrapper
    output logic                 [NumBanks-1:1]   ext_bank_req_valid_o,
    output nj_pkg::nj_tcdm_req_t [NumBanks-1:1]   ext_bank_req_o,
    input  logic                 [NumBanks-1:1]   ext_bank_busy_i,
    input  nj_pkg::nj_tcdm_rsp_t [NumBanks-1:1]   ext_bank_rsp_i,
    // Reservation clears of the other banks in, bank 0's out
    input  logic                 [NumHarts-1:0]   ext_res_clear_i,
    output logic                 [NumHarts-1:0]   bank0_res_clear_o,
    // Bank 0 ECC events
    output logic                                  ecc_corr_o,
    output logic                                  ecc_uncorr_o,
    output logic                 [RowWidth-1:0]   ecc_addr_o,
    output logic                 [         7:0]   ecc_syndrome_o
);

  import nj_pkg::*;

  logic         [NumBanks-1:0] bank_req_valid;
  nj_tcdm_req_t [NumBanks-1:0] bank_req;
  logic         [NumBanks-1:0] bank_busy;
  nj_tcdm_rsp_t [NumBanks-1:0] bank_rsp;

  nj_tcdm_xbar #(
      .NumPorts(NumPorts),
      .NumBanks(NumBanks),
      .NumWords(Cfg.TcdmBytes / 8)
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

  nj_tcdm_bank #(
      .NumBanks(NumBanks),
      .Words   (Cfg.TcdmBankWords),
      .NumHarts(NumHarts)
  ) u_bank (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (bank_req_valid[0]),
      .req_i         (bank_req[0]),
      .busy_o        (bank_busy[0]),
      .rsp_o         (bank_rsp[0]),
      .res_clear_o   (bank0_res_clear_o),
      .res_clear_i   (bank0_res_clear_o | ext_res_clear_i),
      .ecc_corr_o    (ecc_corr_o),
      .ecc_uncorr_o  (ecc_uncorr_o),
      .ecc_addr_o    (ecc_addr_o),
      .ecc_syndrome_o(ecc_syndrome_o)
  );

  assign ext_bank_req_valid_o = bank_req_valid[NumBanks-1:1];
  assign ext_bank_req_o = bank_req[NumBanks-1:1];
  assign bank_busy[NumBanks-1:1] = ext_bank_busy_i;
  assign bank_rsp[NumBanks-1:1] = ext_bank_rsp_i;

endmodule
