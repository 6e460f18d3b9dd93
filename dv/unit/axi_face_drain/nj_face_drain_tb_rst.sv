// nj_face_drain_tb_rst: the cluster's held system reset in the SoC domain, as the bench's
// model of it. hold_q (a flop on the power-on reset) is set while the system reset is
// asserted and the drain is busy; the system reset request is the debugger's request
// (ndm_req_i) or hold_q; the system reset asserts at once with the request (or the
// power-on reset) and releases two rising edges after the request ends, as the common
// reset synchronizer does. So the system reset is released only once busy_i has been low.
`timescale 1ns / 1ps
module nj_face_drain_tb_rst (
    input  logic clk_i,
    input  logic por_ni,      // power-on reset
    input  logic ndm_req_i,   // system reset request (any time in the cycle)
    input  logic busy_i,      // the drain's busy_o
    output logic sys_rst_no
);

  localparam int unsigned SyncStages = 2;

  logic                  hold_q;
  logic                  req_rst_n;
  logic [SyncStages-1:0] sync_q;

  always_ff @(posedge clk_i or negedge por_ni) begin : proc_hold
    if (!por_ni) hold_q <= 1'b0;
    else hold_q <= !sys_rst_no && busy_i;
  end

  assign req_rst_n = por_ni && !ndm_req_i && !hold_q;

  always_ff @(posedge clk_i or negedge req_rst_n) begin : proc_sync
    if (!req_rst_n) sync_q <= '0;
    else sync_q <= {sync_q[SyncStages-2:0], 1'b1};
  end

  assign sys_rst_no = sync_q[SyncStages-1];

endmodule
