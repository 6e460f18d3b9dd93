// nj_tcdm_syn_top: synthesis and timing wrapper of the TCDM crossbar with one bank.
//
// The full edge_main crossbar (all ports, all banks' arbiters, request and response muxes)
// with bank 0 built as nj_tcdm_bank; the other banks' request, hold and response signals
// are ports of the wrapper, constrained like register boundaries in the SDC, so that the
// crossbar logic stays whole while only one bank's SRAM, SECDED and merge logic is built.
// Bank 0's s2 path (SRAM output register, correction, response mux) is the real one, and so
// are its scrub, injection, initialization and MBIST paths, whose controls are ports here.
module nj_tcdm_syn_top #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    localparam int unsigned NumPorts = nj_cfg_pkg::tcdm_ports(Cfg),
    localparam int unsigned NumBanks = Cfg.TcdmBanks,
    localparam int unsigned NumHarts = Cfg.NumHarts,
    localparam int unsigned RowWidth = $clog2(Cfg.TcdmBankWords)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  hold_i,
    // Master ports
    input  logic                 [NumPorts-1:0]   port_req_valid_i,
    input  nj_pkg::nj_tcdm_req_t [NumPorts-1:0]   port_req_i,
    input  nj_pkg::nj_tcdm_src_e [NumPorts-1:0]   port_src_i,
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
    // Bank 0 reliability controls (registers of nj_tcdm_ctrl in the cluster)
    input  logic                                  init_i,
    input  logic                 [RowWidth-1:0]   init_row_i,
    input  logic                                  mbist_en_i,
    input  logic                                  mbist_req_i,
    input  logic                                  mbist_we_i,
    input  logic                 [RowWidth-1:0]   mbist_row_i,
    input  logic                 [        71:0]   mbist_wdata_i,
    output logic                 [        71:0]   mbist_rdata_o,
    input  logic                                  scrub_enable_i,
    input  logic                                  scrub_step_i,
    input  logic                 [        15:0]   scrub_wait_i,
    output logic                                  sweep_wrap_o,
    output logic                                  repair_o,
    input  logic                                  inj_en_i,
    input  logic                 [        71:0]   inj_mask_i,
    output logic                                  inj_used_o,
    // Bank 0 ECC events
    output logic                                  ecc_corr_o,
    output logic                                  ecc_uncorr_o,
    output logic                 [RowWidth-1:0]   ecc_addr_o,
    output logic                 [         7:0]   ecc_syndrome_o,
    output nj_pkg::nj_tcdm_src_e                  ecc_src_o
);

  import nj_pkg::*;

  logic         [NumBanks-1:0] bank_req_valid;
  nj_tcdm_req_t [NumBanks-1:0] bank_req;
  logic         [NumBanks-1:0] bank_busy;
  nj_tcdm_rsp_t [NumBanks-1:0] bank_rsp;
  logic [NumBanks-1:0][$clog2(NumPorts)-1:0] bank_port;

  nj_tcdm_xbar #(
      .NumPorts(NumPorts),
      .NumBanks(NumBanks),
      .NumWords(Cfg.TcdmBytes / 8)
  ) u_xbar (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hold_i          (hold_i),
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

  nj_tcdm_bank #(
      .NumBanks(NumBanks),
      .Words   (Cfg.TcdmBankWords),
      .NumHarts(NumHarts)
  ) u_bank (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (bank_req_valid[0]),
      .req_i         (bank_req[0]),
      .req_src_i     (port_src_i[bank_port[0]]),
      .busy_o        (bank_busy[0]),
      .rsp_o         (bank_rsp[0]),
      .res_clear_o   (bank0_res_clear_o),
      .res_clear_i   (bank0_res_clear_o | ext_res_clear_i),
      .init_i        (init_i),
      .init_row_i    (init_row_i),
      .mbist_en_i    (mbist_en_i),
      .mbist_req_i   (mbist_req_i),
      .mbist_we_i    (mbist_we_i),
      .mbist_row_i   (mbist_row_i),
      .mbist_wdata_i (mbist_wdata_i),
      .mbist_rdata_o (mbist_rdata_o),
      .scrub_enable_i(scrub_enable_i),
      .scrub_step_i  (scrub_step_i),
      .scrub_wait_i  (scrub_wait_i),
      .sweep_wrap_o  (sweep_wrap_o),
      .repair_o      (repair_o),
      .inj_en_i      (inj_en_i),
      .inj_mask_i    (inj_mask_i),
      .inj_used_o    (inj_used_o),
      .ecc_corr_o    (ecc_corr_o),
      .ecc_uncorr_o  (ecc_uncorr_o),
      .ecc_addr_o    (ecc_addr_o),
      .ecc_syndrome_o(ecc_syndrome_o),
      .ecc_src_o     (ecc_src_o)
  );

  // The other banks' granted-port indices select their master classes outside.
  logic unused_bank_port;
  assign unused_bank_port = ^bank_port[NumBanks-1:1];

  assign ext_bank_req_valid_o = bank_req_valid[NumBanks-1:1];
  assign ext_bank_req_o = bank_req[NumBanks-1:1];
  assign bank_busy[NumBanks-1:1] = ext_bank_busy_i;
  assign bank_rsp[NumBanks-1:1] = ext_bank_rsp_i;

endmodule
