// nj_power_axi_mon: outstanding-transaction monitor of one AXI4 port for the power controller.
//
// Observes the port's valid/ready pairs without driving anything. Counts accepted AW (until
// the B handshake) and accepted AR (until the R handshake with last). idle_o is high in a
// cycle in which no AW, W or AR is presented and both counts are zero. idle_o is
// combinational from the port's valids and the count registers, so it describes the same
// cycle as the hart status the power controller combines it with. rst_ni is the reset of
// the observed port (the system reset), so a transaction the port drops on ndmreset is not
// left counted; no answer to a dropped transaction reaches a watched port afterwards (the
// SoC-face drains absorb those while the system reset is held), so every B and last R
// decrements its count. MaxTxn: the most transactions per direction the port can have
// outstanding (the counters hold it; the bound checker asserts it and that no B or last R
// arrives at a count of zero). Latency: a presented request clears idle_o in its cycle;
// idle_o rises in the cycle after the last B or last-R handshake.
module nj_power_axi_mon #(
    parameter  int unsigned MaxTxn   = nj_pkg::AxiIcSubPortMaxTxn,
    localparam int unsigned CntWidth = $clog2(MaxTxn + 1)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // observed port
    input  nj_pkg::nj_axi_req_t axi_req_i,
    input  nj_pkg::nj_axi_rsp_t axi_rsp_i,
    // state
    output logic                idle_o
);

  if (MaxTxn < 1) begin : gen_max_check
    $error("nj_power_axi_mon: MaxTxn must be at least 1");
  end

  logic [CntWidth-1:0] wr_cnt_q;
  logic [CntWidth-1:0] rd_cnt_q;
  logic                aw_fire;
  logic                b_fire;
  logic                ar_fire;
  logic                rlast_fire;

  assign aw_fire = axi_req_i.aw_valid && axi_rsp_i.aw_ready;
  assign b_fire = axi_rsp_i.b_valid && axi_req_i.b_ready;
  assign ar_fire = axi_req_i.ar_valid && axi_rsp_i.ar_ready;
  assign rlast_fire = axi_rsp_i.r_valid && axi_req_i.r_ready && axi_rsp_i.r.last;

  // The port is idle in a cycle without presented requests and without outstanding ones.
  assign idle_o = !axi_req_i.aw_valid && !axi_req_i.w_valid && !axi_req_i.ar_valid &&
      (wr_cnt_q == '0) && (rd_cnt_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_cnt_regs
    if (!rst_ni) begin
      wr_cnt_q <= '0;
      rd_cnt_q <= '0;
    end else begin
      wr_cnt_q <= wr_cnt_q + CntWidth'(aw_fire) - CntWidth'(b_fire);
      rd_cnt_q <= rd_cnt_q + CntWidth'(ar_fire) - CntWidth'(rlast_fire);
    end
  end

endmodule
