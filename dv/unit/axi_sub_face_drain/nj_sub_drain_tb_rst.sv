// nj_sub_drain_tb_rst: the reset tree's SoC-domain part of the sequence after ndmreset, as
// the bench's model of it. drain_o (a register on the power-on reset) rises the cycle after
// a request (req_i) is seen; the bridge's reset (bridge_rst_no) asserts knobs_i.rst_dly
// drain cycles later (at least one), so drain mode covers it. drain_o falls, and the
// bridge's reset releases with it, once the request has ended, the bridge's reset has been
// asserted, and open_i has been low for knobs_i.tail + 1 cycles: drain_o falls only after
// open_o has been low, as the reset sequence releases the SoC system reset.
`timescale 1ns / 1ps
module nj_sub_drain_tb_rst (
    input  logic                            clk_i,
    input  logic                            por_ni,
    input  logic                            req_i,
    input  nj_sub_drain_tb_pkg::rst_knobs_t knobs_i,
    input  logic                            open_i,
    output logic                            drain_o,
    output logic                            bridge_rst_no
);

  logic       bridge_rst_q;
  logic [3:0] dly_q;
  logic [2:0] low_q;

  always_ff @(posedge clk_i or negedge por_ni) begin : proc_drain
    if (!por_ni) begin
      drain_o <= 1'b0;
      bridge_rst_q <= 1'b0;
      dly_q <= '0;
      low_q <= '0;
    end else if (!drain_o) begin
      if (req_i) begin
        drain_o <= 1'b1;
        dly_q <= knobs_i.rst_dly;
        low_q <= '0;
      end
    end else begin
      if (dly_q <= 4'd1) bridge_rst_q <= 1'b1;
      else dly_q <= dly_q - 4'd1;
      if (req_i || open_i) low_q <= '0;
      else if (low_q != 3'd7) low_q <= low_q + 3'd1;
      if (!req_i && !open_i && bridge_rst_q && (low_q >= {1'b0, knobs_i.tail})) begin
        drain_o <= 1'b0;
        bridge_rst_q <= 1'b0;
      end
    end
  end

  assign bridge_rst_no = por_ni && !bridge_rst_q;

endmodule
