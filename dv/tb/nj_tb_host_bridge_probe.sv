// nj_tb_host_bridge_probe: what the host slave's CDC bridge (u_soc_face.u_host_bridge) had
// presented at its SoC face when the reset sequence's drain mode began (test bench only,
// always on; read by the host agent through the test-bench control interface).
//
// At each rise of drain mode (the reset tree's SoC drain register, drain_i) it keeps, for
// the last normal cycle before it, which of the bridge's AW, W and AR had valid without
// ready (waiting_o bit 0, 1, 2), and counts the rises (drain_rises_o). Inputs are sampled at
// the SoC clock's rising edge, so the values kept are those of the cycle before the first
// drain-mode cycle. Reset: the SoC power-on reset of the bench.
module nj_tb_host_bridge_probe (
    input  logic                clk_i,
    input  logic                rst_ni,
    // the reset sequence's drain mode (SoC domain)
    input  logic                drain_i,
    // the bridge's subordinate face: the drain's request, the bridge's response
    input  nj_pkg::nj_axi_req_t bridge_req_i,
    input  nj_pkg::nj_axi_rsp_t bridge_rsp_i,
    // at the last rise: AW, W, AR valid without ready in the last normal cycle
    output logic [2:0]          waiting_o,
    output int unsigned         drain_rises_o
);
  logic       drain_q;
  logic [2:0] waiting_q;
  logic [2:0] waiting;

  assign waiting = {
    bridge_req_i.ar_valid && !bridge_rsp_i.ar_ready,
    bridge_req_i.w_valid && !bridge_rsp_i.w_ready,
    bridge_req_i.aw_valid && !bridge_rsp_i.aw_ready
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_probe
    if (!rst_ni) begin
      drain_q       <= 1'b0;
      waiting_q     <= '0;
      waiting_o     <= '0;
      drain_rises_o <= 0;
    end else begin
      drain_q   <= drain_i;
      waiting_q <= waiting;
      if (drain_i && !drain_q) begin
        waiting_o     <= waiting_q;
        drain_rises_o <= drain_rises_o + 1;
      end
    end
  end
endmodule
