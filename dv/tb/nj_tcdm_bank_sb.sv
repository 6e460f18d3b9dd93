// nj_tcdm_bank_sb: shadow-memory scoreboard bound into every TCDM bank (nj_tcdm_bank).
//
// Follows the bank's pipeline writes to the SRAM: every write (a full write in s1, a merge,
// AMO or scrub write in s3) stores its data word (before encoding) in a shadow row; memory
// initialization stores zero; while MBIST owns the SRAM every row is forgotten. Every checked read answered in s2
// must return the shadow row's word when the row was written since time 0 and the read
// was not uncorrectable. A write in the cycle of the s2 response lands after the check
// (the read saw the row before it). The shadow, like the SRAM, keeps its contents through a
// reset. Mismatches are counted in nj_tb_pkg::bank_sb_errors (the first ones printed), so
// a stale or wrong read of any master is caught where it leaves the bank, whatever later
// accesses do to the row.
module nj_tcdm_bank_sb #(
    parameter int unsigned Words = 512,
    localparam int unsigned RowWidth = $clog2(Words)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                pipe_req_i,
    input logic                pipe_we_i,
    input logic [RowWidth-1:0] pipe_row_i,
    input logic [        63:0] pipe_wdata_i,
    input logic                init_i,
    input logic [RowWidth-1:0] init_row_i,
    input logic                mbist_en_i,
    input logic                read_s2_i,
    input logic [RowWidth-1:0] row_s2_i,
    input logic [        63:0] rdata_s2_i,
    input logic                double_err_s2_i
);
  logic [63:0] shadow[Words];
  bit written[Words];

  always @(posedge clk_i) begin
    if (rst_ni && !mbist_en_i && read_s2_i && !double_err_s2_i && written[row_s2_i]) begin
      nj_tb_pkg::bank_sb_reads++;
      if (rdata_s2_i !== shadow[row_s2_i]) begin
        nj_tb_pkg::bank_sb_errors++;
        if (nj_tb_pkg::bank_sb_errors <= 10) begin
          $display("TCDM BANK SB ERROR: %m row %0d read 0x%016h, last written 0x%016h at %0t",
                   row_s2_i, rdata_s2_i, shadow[row_s2_i], $time);
        end
      end
    end
    if (mbist_en_i) begin
      foreach (written[r]) written[r] <= 1'b0;
    end else if (init_i) begin
      shadow[init_row_i] <= '0;
      written[init_row_i] <= 1'b1;
    end else if (pipe_req_i && pipe_we_i) begin
      shadow[pipe_row_i] <= pipe_wdata_i;
      written[pipe_row_i] <= 1'b1;
    end
  end
endmodule
