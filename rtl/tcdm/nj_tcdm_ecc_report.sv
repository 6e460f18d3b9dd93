// nj_tcdm_ecc_report: merges the banks' registered ECC events into one record per cycle.
//
// Counts the banks that corrected and the banks that found an uncorrectable error, and
// selects the uncorrectable error of the lowest-numbered reporting bank (its word address is
// row * NumBanks + bank). One register stage: an event of the banks' event registers in
// cycle t is in ecc_o in cycle t+1. No handshake; ecc_o holds zero counts when nothing
// happened.
module nj_tcdm_ecc_report #(
    parameter int unsigned NumBanks = 32,
    parameter int unsigned RowWidth = 9
) (
    input logic clk_i,
    input logic rst_ni,

    // Per-bank events (registers in the banks)
    input logic                 [NumBanks-1:0]               corr_i,
    input logic                 [NumBanks-1:0]               uncorr_i,
    input logic                 [NumBanks-1:0][RowWidth-1:0] row_i,
    input logic                 [NumBanks-1:0][         7:0] syndrome_i,
    input nj_pkg::nj_tcdm_src_e [NumBanks-1:0]               src_i,

    // Merged record
    output nj_pkg::nj_tcdm_ecc_evt_t ecc_o
);

  import nj_pkg::*;

  localparam int unsigned BankBits = $clog2(NumBanks);

  if ((NumBanks < 2) || (NumBanks > 32) || ((NumBanks & (NumBanks - 1)) != 0)) begin : gen_chk
    $error("nj_tcdm_ecc_report: NumBanks must be a power of two from 2 to 32");
  end
  if (BankBits + RowWidth > TcdmAddrWidth) begin : gen_check_rows
    $error("nj_tcdm_ecc_report: rows and banks exceed the word address");
  end

  logic [NumBanks-1:0] uncorr_first;
  nj_tcdm_ecc_evt_t ecc_d;
  nj_tcdm_ecc_evt_t ecc_q;

  // One-hot lowest reporting bank.
  always_comb begin : proc_first
    logic seen;
    seen = 1'b0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      uncorr_first[b] = uncorr_i[b] && !seen;
      seen = seen || uncorr_i[b];
    end
  end

  // AND-OR selection of the lowest bank's fields.
  always_comb begin : proc_record
    ecc_d = '0;
    ecc_d.corr_count = TcdmEvtCountWidth'($countones(corr_i));
    ecc_d.uncorr_count = TcdmEvtCountWidth'($countones(uncorr_i));
    ecc_d.uncorr_valid = |uncorr_i;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (uncorr_first[b]) begin
        ecc_d.uncorr_addr = ecc_d.uncorr_addr |
            TcdmAddrWidth'({row_i[b], BankBits'(b)});
        ecc_d.uncorr_syndrome = ecc_d.uncorr_syndrome | syndrome_i[b];
        ecc_d.uncorr_src = nj_tcdm_src_e'(ecc_d.uncorr_src | src_i[b]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_record_q
    if (!rst_ni) begin
      ecc_q <= '0;
    end else begin
      ecc_q <= ecc_d;
    end
  end

  assign ecc_o = ecc_q;

endmodule
