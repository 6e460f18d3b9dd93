// nj_tech_sram_sp (formal model): the single-port SRAM wrapper's port behaviour for the
// TCDM bank's proofs.
//
// Same ports and timing as rtl/tech/nj_tech_sram_sp.sv (one access per cycle; a read's word
// on rdata_o from the next cycle on, held until the next read; no write mask), for any
// Words, Width 72 (a SECDED code word). Only one word is stored: the row the harness
// follows (nj_tcdm_bank_formal's track_row_i, a free input held constant). A read of any
// other row returns an arbitrary word (the harness's free input sram_other_rdata_i), which
// covers every content those rows can have. The stored word is kept as the last written
// code word, whether that was a valid code word (its check bits those of its data under
// the bank's encoder), and an error pattern: every write clears the pattern; the harness's
// free input sram_flip_i (constrained there) XORs into it at the clock edge, as the
// behavioural model's inject_flip does, and a write in the same cycle wins. A read keeps
// the three parts of the word it read, for the harness's SECDED contract. Read by the
// proof harness in place of the behavioural model; the upward references tie it to it.
module nj_tech_sram_sp #(
    parameter int unsigned Words = 512,
    parameter int unsigned Width = 72,
    localparam int unsigned AddrWidth = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  localparam int unsigned DataBits = 64;

  if (Width != DataBits + 8) begin : gen_width_check
    $error("nj_tech_sram_sp formal model: Width must be 72 (a SECDED code word)");
  end

  logic [AddrWidth-1:0] track_row;
  logic [    Width-1:0] flip_mask;
  logic [    Width-1:0] other_rdata;
  logic                 track_access;
  logic [    Width-1:0] wdata_code;
  logic                 wdata_valid;

  // Stored word of the followed row
  logic [    Width-1:0] written_q;
  logic                 written_valid_q;
  logic [    Width-1:0] err_mask_q;
  // Last read
  logic                 rd_track_q;
  logic [    Width-1:0] rd_written_q;
  logic                 rd_valid_q;
  logic [    Width-1:0] rd_err_q;
  logic [    Width-1:0] rd_other_q;

  assign track_row = AddrWidth'(nj_tcdm_bank_formal.track_row_i);
  assign flip_mask = Width'(nj_tcdm_bank_formal.sram_flip_i);
  assign other_rdata = Width'(nj_tcdm_bank_formal.sram_other_rdata_i);
  assign track_access = req_i && (addr_i == track_row);

  nj_ecc_secded_enc u_check (
      .data_i(wdata_i[DataBits-1:0]),
      .code_o(wdata_code)
  );

  assign wdata_valid = (wdata_code == wdata_i);

  always_ff @(posedge clk_i) begin : proc_word
    if (track_access && we_i) begin
      written_q       <= wdata_i;
      written_valid_q <= wdata_valid;
      err_mask_q      <= '0;
    end else begin
      err_mask_q <= err_mask_q ^ flip_mask;
    end
  end

  always_ff @(posedge clk_i) begin : proc_read
    if (req_i && !we_i) begin
      rd_track_q   <= track_access;
      rd_written_q <= written_q;
      rd_valid_q   <= written_valid_q;
      rd_err_q     <= err_mask_q;
      rd_other_q   <= other_rdata;
    end
  end

  assign rdata_o = rd_track_q ? (rd_written_q ^ rd_err_q) : rd_other_q;

endmodule
