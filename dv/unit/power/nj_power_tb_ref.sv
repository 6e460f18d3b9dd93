// nj_power_tb_ref: reference model of the power controller's cluster side, written from the
// power chapter ("Q-channel states", "Quiesce conditions", "What stops and what waits",
// "Latencies") and the AMBA Low Power Interface Specification, Q-Channel interface.
//
// Cycle-level: QREQn through two flops (reset 0); the state register, QACCEPTn, QDENY, the
// stops and the denial event are loaded from the next state. Reset state STOPPED (QACCEPTn
// and QDENY low, stops high, host gate closed), as the specification's device resets: with
// QREQn high at the release the model passes EXIT to RUN, with QREQn low it stays in
// STOPPED until QREQn rises. The host gate closes AW and AR
// each in a cycle in which nothing is presented on it or the presented one is accepted, one
// cycle after the stop at the earliest; closed and waiting are registers (waiting: an AW or
// AR held at the closed gate, or presented below it and not accepted while the stop is
// high, which the gate cannot close behind). A watched port is
// idle in a cycle with no AW, W or AR presented and no accepted AW without its B or AR
// without its last R from an earlier cycle; it is combined with the hart status and the DMA
// level of the same cycle. The quiet condition, the activity (host waiting or DMI pending)
// and the busy level are registered once. In REQUEST activity denies first, then quiet
// accepts, then the timeout denies: the timeout allows timeout_i + 1 evaluations of the
// quiet condition, counted from the first cycle after the host gate was seen closed. The
// host gate and the port counts take the system reset (sys_rst_ni, applied at a clock edge:
// the bench compares nothing around it), the channel state the power-on reset; a B or last
// R that finds its count at 0 leaves it at 0 and is legal only for a transaction a system
// reset dropped; timer_busy_i (the timer's quiet term, driven by the bench) keeps the quiet
// condition false.
// Outputs are the expected values of the design's.
`timescale 1ns / 1ps
module nj_power_tb_ref #(
    parameter int unsigned NumHarts = 8,
    parameter int unsigned NumPorts = 4
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   sys_rst_ni,
    input  logic                                   qreqn_i,
    input  nj_pkg::nj_hart_status_t [NumHarts-1:0] hart_status_i,
    input  logic                                   dma_idle_i,
    input  logic                                   dmi_pending_i,
    input  logic                    [        15:0] timeout_i,
    input  logic                                   timer_busy_i,
    // host gate: manager face (from the bridge) and subordinate response
    input  nj_pkg::nj_axi_req_t                    host_up_req_i,
    input  nj_pkg::nj_axi_rsp_t                    host_dn_rsp_i,
    // other watched ports (index 0 is the host port after the gate)
    input  nj_pkg::nj_axi_req_t     [NumPorts-1:0] port_req_i,
    input  nj_pkg::nj_axi_rsp_t     [NumPorts-1:0] port_rsp_i,
    // expected values
    output logic                                   qacceptn_o,
    output logic                                   qdeny_o,
    output logic                                   stop_o,
    output logic                                   evt_deny_o,
    output logic                                   aw_block_o,
    output logic                                   ar_block_o,
    output logic                                   closed_o,
    output logic                                   waiting_o,
    output logic                                   busy_o,
    output logic                                   quiet_o,
    output logic                                   ports_idle_o,
    output int                                     state_o,
    output logic                                   deny_by_activity_o,
    output logic                                   qreqn_sampled_o
);
  import nj_pkg::*;

  localparam int StRun = 0;
  localparam int StRequest = 1;
  localparam int StStopped = 2;
  localparam int StExit = 3;
  localparam int StDenied = 4;
  localparam int StContinue = 5;

  logic sync1, sync2;
  int state, state_n;
  logic aw_blk, ar_blk, waiting;
  logic quiet, activity, busy;
  logic drain_started;
  int unsigned drain_evals;
  logic [NumPorts-1:0] idle_q;
  int unsigned wr_cnt[NumPorts];
  int unsigned rd_cnt[NumPorts];
  nj_axi_req_t [NumPorts-1:0] req;

  // Port 0 as the gate presents it downstream.
  always_comb begin
    req = port_req_i;
    req[0] = host_up_req_i;
    req[0].aw_valid = host_up_req_i.aw_valid && !aw_blk;
    req[0].ar_valid = host_up_req_i.ar_valid && !ar_blk;
  end

  function automatic bit harts_quiet();
    for (int h = 0; h < NumHarts; h++) begin
      if (!(hart_status_i[h].parked || hart_status_i[h].sleeping) || hart_status_i[h].fp_busy) begin
        return 0;
      end
    end
    return 1;
  endfunction

  always_comb begin
    state_n = state;
    case (state)
      StRun:      if (!sync2) state_n = StRequest;
      StRequest: begin
        if (activity) state_n = StDenied;
        else if (quiet) state_n = StStopped;
        else if (drain_started && (drain_evals >= 32'(timeout_i))) state_n = StDenied;
      end
      StStopped:  if (sync2) state_n = StExit;
      StExit:     state_n = StRun;
      StDenied:   if (sync2) state_n = StContinue;
      StContinue: state_n = StRun;
      default:    state_n = StRun;
    endcase
  end

  always @(posedge clk_i or negedge rst_ni) begin : proc_model
    if (!rst_ni) begin
      sync1 <= 1'b0;
      sync2 <= 1'b0;
      state <= StStopped;
      qacceptn_o <= 1'b0;
      qdeny_o <= 1'b0;
      stop_o <= 1'b1;
      evt_deny_o <= 1'b0;
      aw_blk <= 1'b1;
      ar_blk <= 1'b1;
      waiting <= 1'b0;
      quiet <= 1'b0;
      activity <= 1'b0;
      busy <= 1'b0;  // power chapter: QACTIVE resets to 0, the busy level too
      drain_started <= 1'b0;
      drain_evals <= 0;
      idle_q <= '0;
      deny_by_activity_o <= 1'b0;
      for (int m = 0; m < NumPorts; m++) begin
        wr_cnt[m] = 0;
        rd_cnt[m] = 0;
      end
    end else begin
      automatic logic [NumPorts-1:0] idle_now;
      automatic bit all_idle;
      sync1 <= qreqn_i;
      sync2 <= sync1;
      state <= state_n;
      qacceptn_o <= !((state_n == StStopped) || (state_n == StExit));
      qdeny_o <= (state_n == StDenied);
      stop_o <= (state_n == StRequest) || (state_n == StStopped);
      evt_deny_o <= (state == StRequest) && (state_n == StDenied);
      if ((state == StRequest) && (state_n == StDenied)) deny_by_activity_o <= activity;
      // Host gate (system reset: closed).
      aw_blk <= !sys_rst_ni || (stop_o && (aw_blk || !req[0].aw_valid || host_dn_rsp_i.aw_ready));
      ar_blk <= !sys_rst_ni || (stop_o && (ar_blk || !req[0].ar_valid || host_dn_rsp_i.ar_ready));
      waiting <= sys_rst_ni && ((aw_blk && host_up_req_i.aw_valid) ||
          (ar_blk && host_up_req_i.ar_valid) ||
          (stop_o && req[0].aw_valid && !host_dn_rsp_i.aw_ready) ||
          (stop_o && req[0].ar_valid && !host_dn_rsp_i.ar_ready));
      // Port counts (system reset: nothing outstanding). No answer to a transaction the
      // reset dropped reaches a port afterwards: a response at a count of 0 is an error.
      if (!sys_rst_ni) begin
        for (int m = 0; m < NumPorts; m++) begin
          wr_cnt[m] = 0;
          rd_cnt[m] = 0;
        end
      end
      // Watched ports: idle in this cycle (before this cycle's handshakes are counted).
      for (int m = 0; m < NumPorts; m++) begin
        idle_now[m] = !req[m].aw_valid && !req[m].w_valid && !req[m].ar_valid &&
            (wr_cnt[m] == 0) && (rd_cnt[m] == 0);
        // A response answers a transaction accepted in an earlier cycle.
        if (port_rsp_i[m].b_valid && req[m].b_ready) begin
          if (wr_cnt[m] != 0) wr_cnt[m]--;
          else $display("ERROR t=%0t: model: B on port %0d without AW", $time, m);
        end
        if (req[m].aw_valid && port_rsp_i[m].aw_ready) wr_cnt[m]++;
        if (port_rsp_i[m].r_valid && req[m].r_ready && port_rsp_i[m].r.last) begin
          if (rd_cnt[m] != 0) rd_cnt[m]--;
          else $display("ERROR t=%0t: model: R on port %0d without AR", $time, m);
        end
        if (req[m].ar_valid && port_rsp_i[m].ar_ready) rd_cnt[m]++;
      end
      idle_q <= idle_now;
      all_idle = harts_quiet() && dma_idle_i && (&idle_now);
      busy <= !all_idle;
      quiet <= all_idle && aw_blk && ar_blk && !timer_busy_i;
      activity <= waiting || dmi_pending_i;
      if (state != StRequest) begin
        drain_started <= 1'b0;
        drain_evals <= 0;
      end else if (drain_started) begin
        drain_evals <= drain_evals + 1;
      end else begin
        drain_started <= aw_blk && ar_blk;
      end
    end
  end

  assign aw_block_o = aw_blk;
  assign ar_block_o = ar_blk;
  assign closed_o = aw_blk && ar_blk;
  assign waiting_o = waiting;
  assign busy_o = busy;
  assign quiet_o = quiet;
  assign ports_idle_o = &idle_q;  // the previous cycle's
  assign state_o = state;
  assign qreqn_sampled_o = sync1;

endmodule
