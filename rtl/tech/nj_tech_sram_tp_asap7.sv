// nj_tech_sram_tp_asap7: ASAP7 tiling of a one-read one-write SRAM from the platform's
// register-file macros.
//
// Same behaviour as nj_tech_sram_tp (one-cycle read, rd_data_o held until the next read,
// a read and a write of one word in one cycle read the old word, as the simulation model
// of the macros does). Both macro clocks are clk_i. The tile type is chosen by depth: up to
// 32 words fakeregfile_32x46, up to 64 words fakeregfile_64x64, deeper arrays
// fakeregfile_128x64 in Rows = Words / 128 rows. Cols tiles side by side hold the width;
// the last tile's unused bits are written zero. The row select of a read is registered to
// steer the read mux in the next cycle. The write mask is all ones.
module nj_tech_sram_tp_asap7 #(
    parameter int unsigned Words = 64,
    parameter int unsigned Width = 128,
    localparam int unsigned AddrWidth = $clog2(Words)
) (
    input  logic                 clk_i,
    // write port
    input  logic                 wr_req_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [    Width-1:0] wr_data_i,
    // read port
    input  logic                 rd_req_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    Width-1:0] rd_data_o
);

  localparam int unsigned MacroDepth = (Words <= 32) ? 32 : (Words <= 64) ? 64 : 128;
  localparam int unsigned MacroWidth = (Words <= 32) ? 46 : 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Rows = (Words > MacroDepth) ? (Words / MacroDepth) : 1;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;

  if ((Words < 2) || ((Words & (Words - 1)) != 0)) begin : gen_words_check
    $error("nj_tech_sram_tp_asap7: Words must be a power of two of at least 2");
  end

  logic [Cols*MacroWidth-1:0] wide_wdata;
  logic [Cols*MacroWidth-1:0] wide_rdata;
  logic [  MacroWidth-1:0]    tile_rdata    [Rows][Cols];
  logic [  MacroWidth-1:0]    tile_mask;
  logic [MacroAddrWidth-1:0]  macro_wr_addr;
  logic [MacroAddrWidth-1:0]  macro_rd_addr;
  logic [    RowWidth-1:0]    wr_row;
  logic [    RowWidth-1:0]    rd_row;
  logic [    RowWidth-1:0]    rd_row_q;

  always_comb begin : proc_wide_wdata
    wide_wdata = '0;
    wide_wdata[Width-1:0] = wr_data_i;
  end

  assign tile_mask = '1;
  assign macro_wr_addr = MacroAddrWidth'(wr_addr_i);
  assign macro_rd_addr = MacroAddrWidth'(rd_addr_i);

  if (Rows > 1) begin : gen_row_sel
    assign wr_row = wr_addr_i[AddrWidth-1-:RowWidth];
    assign rd_row = rd_addr_i[AddrWidth-1-:RowWidth];
  end else begin : gen_one_row
    assign wr_row = '0;
    assign rd_row = '0;
  end

  always_ff @(posedge clk_i) begin : proc_rd_row
    if (rd_req_i) begin
      rd_row_q <= rd_row;
    end
  end

  for (genvar r = 0; r < Rows; r++) begin : gen_row
    for (genvar c = 0; c < Cols; c++) begin : gen_col
      logic tile_wen;
      logic tile_ren;
      assign tile_wen = wr_req_i && (wr_row == RowWidth'(r));
      assign tile_ren = rd_req_i && (rd_row == RowWidth'(r));
      if (MacroDepth == 32) begin : gen_32x46
        fakeregfile_32x46 u_macro (
            .wclk     (clk_i),
            .wen_in   (tile_wen),
            .waddr_in (macro_wr_addr),
            .wdata_in (wide_wdata[c*MacroWidth+:MacroWidth]),
            .wmask_in (tile_mask),
            .rclk     (clk_i),
            .ren_in   (tile_ren),
            .raddr_in (macro_rd_addr),
            .rdata_out(tile_rdata[r][c])
        );
      end else if (MacroDepth == 64) begin : gen_64x64
        fakeregfile_64x64 u_macro (
            .wclk     (clk_i),
            .wen_in   (tile_wen),
            .waddr_in (macro_wr_addr),
            .wdata_in (wide_wdata[c*MacroWidth+:MacroWidth]),
            .wmask_in (tile_mask),
            .rclk     (clk_i),
            .ren_in   (tile_ren),
            .raddr_in (macro_rd_addr),
            .rdata_out(tile_rdata[r][c])
        );
      end else begin : gen_128x64
        fakeregfile_128x64 u_macro (
            .wclk     (clk_i),
            .wen_in   (tile_wen),
            .waddr_in (macro_wr_addr),
            .wdata_in (wide_wdata[c*MacroWidth+:MacroWidth]),
            .wmask_in (tile_mask),
            .rclk     (clk_i),
            .ren_in   (tile_ren),
            .raddr_in (macro_rd_addr),
            .rdata_out(tile_rdata[r][c])
        );
      end
    end
  end

  always_comb begin : proc_read_mux
    wide_rdata = '0;
    for (int unsigned r = 0; r < Rows; r++) begin
      if (rd_row_q == RowWidth'(r)) begin
        for (int unsigned c = 0; c < Cols; c++) begin
          wide_rdata[c*MacroWidth+:MacroWidth] = tile_rdata[r][c];
        end
      end
    end
  end

  assign rd_data_o = wide_rdata[Width-1:0];

  // The last tile's unused bits are read and dropped.
  logic unused_rdata;
  assign unused_rdata = ^wide_rdata;

endmodule
