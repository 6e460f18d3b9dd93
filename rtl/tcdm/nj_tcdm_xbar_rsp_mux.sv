// nj_tcdm_xbar_rsp_mux: response mux of one TCDM port in the crossbar.
//
// Combinational one-hot AND-OR mux (s2) of the banks' responses (rdata, err, sc_fail) under
// the port's bank select, plus the port's out-of-range response (err, sc_fail for an SC,
// rdata zero). valid is the OR of the select and the out-of-range valid; the bank's own
// valid is not used. Every port uses an identical instance.
module nj_tcdm_xbar_rsp_mux #(
    parameter int unsigned NumBanks = 32
) (
    // Bank select, one-hot or zero, and the out-of-range response of the port
    input  logic                 [NumBanks-1:0] sel_i,
    input  logic                                oor_valid_i,
    input  logic                                oor_sc_i,
    // s2 responses of all banks
    input  nj_pkg::nj_tcdm_rsp_t [NumBanks-1:0] bank_rsp_i,
    // Response to the port
    output nj_pkg::nj_tcdm_rsp_t                rsp_o
);

  localparam int unsigned DataBits = nj_pkg::TcdmDataWidth;

  logic [DataBits-1:0] rdata;
  logic                err;
  logic                sc_fail;
  logic [NumBanks-1:0] unused_bank_valid;

  always_comb begin : proc_mux
    rdata   = '0;
    err     = 1'b0;
    sc_fail = 1'b0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      rdata   = rdata | (bank_rsp_i[b].rdata & {DataBits{sel_i[b]}});
      err     = err | (bank_rsp_i[b].err && sel_i[b]);
      sc_fail = sc_fail | (bank_rsp_i[b].sc_fail && sel_i[b]);
    end
  end

  assign rsp_o.valid = (|sel_i) || oor_valid_i;
  assign rsp_o.rdata = rdata;
  assign rsp_o.err = err || oor_valid_i;
  assign rsp_o.sc_fail = sc_fail || (oor_valid_i && oor_sc_i);

  for (genvar b = 0; b < NumBanks; b++) begin : gen_unused
    assign unused_bank_valid[b] = bank_rsp_i[b].valid;
  end

endmodule
