// nj_tech_sram_sp_asap7: ASAP7 tiling of a single-port SRAM from the platform's macros.
//
// Same behaviour as nj_tech_sram_sp (one-cycle read, no write mask). The array is split
// into Rows x Cols tiles of one macro type chosen by depth: up to 64 words fakeram7_64x256,
// 128 words fakeram7_128x64, 256 words and more fakeram_256x64 (Rows = Words / 256). When
// the width leaves a remainder of at most 8 bits and Words is a multiple of 512, the
// remainder goes to fakeram_512x8 tiles (a 512 x 72 bank is two 256x64 and one 512x8).
// The row select of a read is registered to steer the read mux in the next cycle.
module nj_tech_sram_sp_asap7 #(
    parameter int unsigned Words = 512,
    parameter int unsigned Width = 72,
    localparam int unsigned AddrWidth = $clog2(Words)
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  localparam int unsigned MacroDepth = (Words <= 64) ? 64 : (Words <= 128) ? 128 : 256;
  localparam int unsigned MacroWidth = (Words <= 64) ? 256 : 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Rows = (Words > MacroDepth) ? (Words / MacroDepth) : 1;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned Remainder = Width % MacroWidth;
  localparam bit UseNarrow = (MacroDepth == 256) && (Remainder > 0) && (Remainder <= 8) &&
                             ((Words % 512) == 0);
  localparam int unsigned WideBits = UseNarrow ? (Width - Remainder) : Width;
  localparam int unsigned Cols = (WideBits + MacroWidth - 1) / MacroWidth;
  localparam int unsigned NarrowRows = Words / 512;
  localparam int unsigned NarrowRowWidth = (NarrowRows > 1) ? $clog2(NarrowRows) : 1;

  if ((Words & (Words - 1)) != 0) begin : gen_words_check
    $error("nj_tech_sram_sp_asap7: Words must be a power of two");
  end

  logic [Cols*MacroWidth-1:0] wide_wdata;
  logic [Cols*MacroWidth-1:0] wide_rdata;
  logic [MacroWidth-1:0]      tile_rdata[Rows][Cols];
  logic [MacroAddrWidth-1:0]  macro_addr;
  logic [RowWidth-1:0]        row_sel;
  logic [RowWidth-1:0]        row_sel_q;

  always_comb begin : proc_wide_wdata
    wide_wdata = '0;
    wide_wdata[WideBits-1:0] = wdata_i[WideBits-1:0];
  end

  assign macro_addr = MacroAddrWidth'(addr_i);

  if (Rows > 1) begin : gen_row_sel
    assign row_sel = addr_i[AddrWidth-1-:RowWidth];
  end else begin : gen_one_row
    assign row_sel = '0;
  end

  always_ff @(posedge clk_i) begin : proc_row_sel
    if (req_i && !we_i) begin
      row_sel_q <= row_sel;
    end
  end

  for (genvar r = 0; r < Rows; r++) begin : gen_row
    for (genvar c = 0; c < Cols; c++) begin : gen_col
      logic tile_ce;
      assign tile_ce = req_i && (row_sel == RowWidth'(r));
      if (MacroDepth == 64) begin : gen_64x256
        fakeram7_64x256 u_macro (
            .rd_out (tile_rdata[r][c]),
            .addr_in(macro_addr),
            .we_in  (we_i),
            .wd_in  (wide_wdata[c*MacroWidth+:MacroWidth]),
            .clk    (clk_i),
            .ce_in  (tile_ce)
        );
      end else if (MacroDepth == 128) begin : gen_128x64
        fakeram7_128x64 u_macro (
            .rd_out (tile_rdata[r][c]),
            .addr_in(macro_addr),
            .we_in  (we_i),
            .wd_in  (wide_wdata[c*MacroWidth+:MacroWidth]),
            .clk    (clk_i),
            .ce_in  (tile_ce)
        );
      end else begin : gen_256x64
        fakeram_256x64 u_macro (
            .rd_out (tile_rdata[r][c]),
            .addr_in(macro_addr),
            .we_in  (we_i),
            .wd_in  (wide_wdata[c*MacroWidth+:MacroWidth]),
            .clk    (clk_i),
            .ce_in  (tile_ce)
        );
      end
    end
  end

  always_comb begin : proc_read_mux
    wide_rdata = '0;
    for (int unsigned r = 0; r < Rows; r++) begin
      if (row_sel_q == RowWidth'(r)) begin
        for (int unsigned c = 0; c < Cols; c++) begin
          wide_rdata[c*MacroWidth+:MacroWidth] = tile_rdata[r][c];
        end
      end
    end
  end

  if (UseNarrow) begin : gen_narrow
    logic [7:0] narrow_rdata[NarrowRows];
    logic [7:0] narrow_wdata;
    logic [NarrowRowWidth-1:0] narrow_sel;
    logic [NarrowRowWidth-1:0] narrow_sel_q;

    always_comb begin : proc_narrow_wdata
      narrow_wdata = '0;
      narrow_wdata[Remainder-1:0] = wdata_i[Width-1-:Remainder];
    end

    if (NarrowRows > 1) begin : gen_narrow_sel
      assign narrow_sel = addr_i[AddrWidth-1-:NarrowRowWidth];
    end else begin : gen_narrow_one
      assign narrow_sel = '0;
    end

    always_ff @(posedge clk_i) begin : proc_narrow_sel
      if (req_i && !we_i) begin
        narrow_sel_q <= narrow_sel;
      end
    end

    for (genvar r = 0; r < NarrowRows; r++) begin : gen_narrow_row
      fakeram_512x8 u_macro (
          .rd_out (narrow_rdata[r]),
          .addr_in(addr_i[8:0]),
          .we_in  (we_i),
          .wd_in  (narrow_wdata),
          .clk    (clk_i),
          .ce_in  (req_i && (narrow_sel == NarrowRowWidth'(r)))
      );
    end

    always_comb begin : proc_narrow_mux
      rdata_o = '0;
      rdata_o[WideBits-1:0] = wide_rdata[WideBits-1:0];
      for (int unsigned r = 0; r < NarrowRows; r++) begin
        if (narrow_sel_q == NarrowRowWidth'(r)) begin
          rdata_o[Width-1-:Remainder] = narrow_rdata[r][Remainder-1:0];
        end
      end
    end
  end else begin : gen_wide_only
    assign rdata_o = wide_rdata[Width-1:0];
  end

endmodule
