// nj_tcdm_xbar: TCDM crossbar from NumPorts masters to NumBanks word-interleaved banks.
//
// Grant in the cycle of the request (combinational from the requests and registered
// arbitration state); each bank grants at most one port per cycle through nj_tcdm_arbiter
// (round robin with an aging class) and the granted request is muxed to the bank, whose
// input register takes it. The bank of a port is addr[BankBits-1:0]. Requests at or beyond
// NumWords are granted at once, touch no bank and are answered with err. The response of
// every grant is valid exactly two cycles later: the crossbar keeps the granted port index
// per bank for two cycles and muxes the bank's s2 response (from the SRAM output register
// through correction) to that port. A bank that raises bank_busy_i (merge in progress) takes
// no request; its requesters wait and age. While hold_i is high nothing is granted, not even
// an out-of-range request. The mux selects are one-hot by construction.
module nj_tcdm_xbar #(
    parameter int unsigned NumPorts = 41,
    parameter int unsigned NumBanks = 32,
    parameter int unsigned NumWords = 16384,
    parameter int unsigned AgeThreshold = 8,
    localparam int unsigned PortIdxWidth = $clog2(NumPorts)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Grant nothing (memory initialization, MBIST); from a register
    input  logic                                  hold_i,
    // Master ports
    input  logic                 [NumPorts-1:0]   port_req_valid_i,
    input  nj_pkg::nj_tcdm_req_t [NumPorts-1:0]   port_req_i,
    output logic                 [NumPorts-1:0]   port_gnt_o,
    output nj_pkg::nj_tcdm_rsp_t [NumPorts-1:0]   port_rsp_o,
    // Bank ports: request into the bank input register, hold, s2 response
    output logic                 [NumBanks-1:0]   bank_req_valid_o,
    output nj_pkg::nj_tcdm_req_t [NumBanks-1:0]   bank_req_o,
    output logic [NumBanks-1:0][PortIdxWidth-1:0] bank_port_o,  // granted port index
    input  logic                 [NumBanks-1:0]   bank_busy_i,
    input  nj_pkg::nj_tcdm_rsp_t [NumBanks-1:0]   bank_rsp_i
);

  import nj_pkg::*;

  localparam int unsigned BankBits = $clog2(NumBanks);
  localparam int unsigned WordBits = $clog2(NumWords);
  localparam int unsigned AgeWidth = $clog2(AgeThreshold + 1);

  if (NumPorts < 2) begin : gen_ports_check
    $error("nj_tcdm_xbar: NumPorts must be at least 2");
  end
  if ((NumBanks < 2) || ((NumBanks & (NumBanks - 1)) != 0)) begin : gen_banks_check
    $error("nj_tcdm_xbar: NumBanks must be a power of two, at least 2");
  end
  if (((NumWords & (NumWords - 1)) != 0) || (NumWords < 2 * NumBanks) ||
      (WordBits > TcdmAddrWidth)) begin : gen_words_check
    $error("nj_tcdm_xbar: NumWords must be a power of two between 2*NumBanks and 2^16");
  end
  if (AgeThreshold < 1) begin : gen_age_check
    $error("nj_tcdm_xbar: AgeThreshold must be at least 1");
  end

  // ---------------------------------------------------------------------------------------
  // s0: address decode and request matrix
  // ---------------------------------------------------------------------------------------
  logic [NumPorts-1:0] port_in_range;
  logic [NumPorts-1:0] port_oor_gnt;
  logic [NumBanks-1:0][NumPorts-1:0] bank_port_req;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_range
    if (WordBits < TcdmAddrWidth) begin : gen_range
      assign port_in_range[p] = (port_req_i[p].addr[TcdmAddrWidth-1:WordBits] == '0);
    end else begin : gen_full_range
      assign port_in_range[p] = 1'b1;
    end
  end

  assign port_oor_gnt = hold_i ? '0 : (port_req_valid_i & ~port_in_range);

  always_comb begin : proc_bank_port_req
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        bank_port_req[b][p] = port_req_valid_i[p] && port_in_range[p] &&
            (port_req_i[p].addr[BankBits-1:0] == BankBits'(b)) && !bank_busy_i[b] && !hold_i;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Aging: one counter per port, since a port has one request pending at a time
  // ---------------------------------------------------------------------------------------
  logic [NumPorts-1:0][AgeWidth-1:0] port_age_q;
  logic [NumPorts-1:0][AgeWidth-1:0] port_age_d;
  // The old flag is a register of its own, used here only for the saturation. Each bank's
  // arbiter keeps its own copy of it (from port_old_d), so no single register drives the
  // grant logic of all banks.
  logic [NumPorts-1:0] port_old_q;
  logic [NumPorts-1:0] port_old_d;
  logic [NumPorts-1:0] port_gnt;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_age
    always_comb begin : proc_age_d
      port_age_d[p] = port_age_q[p];
      if (!port_req_valid_i[p] || port_gnt[p]) begin
        port_age_d[p] = '0;
      end else if (!port_old_q[p]) begin
        port_age_d[p] = port_age_q[p] + AgeWidth'(1);
      end
    end

    assign port_old_d[p] = (port_age_d[p] == AgeWidth'(AgeThreshold));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_age_q
    if (!rst_ni) begin
      port_age_q <= '0;
      port_old_q <= '0;
    end else begin
      port_age_q <= port_age_d;
      port_old_q <= port_old_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // s0: per-bank arbitration and request mux
  // ---------------------------------------------------------------------------------------
  logic [NumBanks-1:0][NumPorts-1:0] bank_gnt;
  logic [NumBanks-1:0][PortIdxWidth-1:0] bank_gnt_idx;
  logic [NumBanks-1:0] bank_gnt_valid;

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    nj_tcdm_arbiter #(
        .NumReq(NumPorts)
    ) u_arbiter (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (bank_port_req[b]),
        .old_next_i (port_old_d),
        .gnt_o      (bank_gnt[b]),
        .gnt_idx_o  (bank_gnt_idx[b]),
        .gnt_valid_o(bank_gnt_valid[b])
    );

    nj_tcdm_xbar_req_mux #(
        .NumPorts(NumPorts)
    ) u_req_mux (
        .sel_i     (bank_gnt[b]),
        .port_req_i(port_req_i),
        .req_o     (bank_req_o[b])
    );
  end

  assign bank_req_valid_o = bank_gnt_valid;
  assign bank_port_o = bank_gnt_idx;

  // A port requests one bank at a time, so at most one bank grants it.
  always_comb begin : proc_port_gnt
    port_gnt = port_oor_gnt;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      port_gnt = port_gnt | bank_gnt[b];
    end
  end

  assign port_gnt_o = port_gnt;

  // ---------------------------------------------------------------------------------------
  // s1, s2: granted port per bank and out-of-range responses per port
  // ---------------------------------------------------------------------------------------
  logic [NumBanks-1:0] bank_valid_s1_q;
  logic [NumBanks-1:0] bank_valid_s2_q;
  logic [NumBanks-1:0][PortIdxWidth-1:0] bank_port_s1_q;
  logic [NumBanks-1:0][PortIdxWidth-1:0] bank_port_s2_q;
  logic [NumPorts-1:0] oor_valid_s1_q;
  logic [NumPorts-1:0] oor_valid_s2_q;
  logic [NumPorts-1:0] oor_sc_s1_q;
  logic [NumPorts-1:0] oor_sc_s2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_valid_q
    if (!rst_ni) begin
      bank_valid_s1_q <= '0;
      bank_valid_s2_q <= '0;
      oor_valid_s1_q  <= '0;
      oor_valid_s2_q  <= '0;
    end else begin
      bank_valid_s1_q <= bank_gnt_valid;
      bank_valid_s2_q <= bank_valid_s1_q;
      oor_valid_s1_q  <= port_oor_gnt;
      oor_valid_s2_q  <= oor_valid_s1_q;
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank_port_q
    always_ff @(posedge clk_i) begin : proc_port_s1
      if (bank_gnt_valid[b]) begin
        bank_port_s1_q[b] <= bank_gnt_idx[b];
      end
    end

    always_ff @(posedge clk_i) begin : proc_port_s2
      if (bank_valid_s1_q[b]) begin
        bank_port_s2_q[b] <= bank_port_s1_q[b];
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_oor_sc_q
    always_ff @(posedge clk_i) begin : proc_oor_sc_s1
      if (port_oor_gnt[p]) begin
        oor_sc_s1_q[p] <= (port_req_i[p].amo == TcdmAmoSc);
      end
    end

    always_ff @(posedge clk_i) begin : proc_oor_sc_s2
      if (oor_valid_s1_q[p]) begin
        oor_sc_s2_q[p] <= oor_sc_s1_q[p];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // s2: response mux from the banks' s2 outputs
  // ---------------------------------------------------------------------------------------
  logic [NumPorts-1:0][NumBanks-1:0] port_rsp_sel;

  always_comb begin : proc_port_rsp_sel
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        port_rsp_sel[p][b] = bank_valid_s2_q[b] && (bank_port_s2_q[b] == PortIdxWidth'(p));
      end
    end
  end

  // One-hot AND-OR mux of the banks' s2 responses; valid comes from the crossbar's own
  // pipeline, so every grant is answered exactly two cycles later.
  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_rsp
    nj_tcdm_xbar_rsp_mux #(
        .NumBanks(NumBanks)
    ) u_rsp_mux (
        .sel_i      (port_rsp_sel[p]),
        .oor_valid_i(oor_valid_s2_q[p]),
        .oor_sc_i   (oor_sc_s2_q[p]),
        .bank_rsp_i (bank_rsp_i),
        .rsp_o      (port_rsp_o[p])
    );
  end

endmodule
