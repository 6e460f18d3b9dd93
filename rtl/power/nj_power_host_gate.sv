// nj_power_host_gate: holds new host AW and AR at the cluster side of the host slave's bridge.
//
// Sits between the host bridge's manager face (up_*) and the narrow interconnect (dn_*).
// While stop_i is high each of AW and AR closes at the first clock edge at which no request
// is presented on it or the presented one is accepted, so a presented valid is never
// withdrawn (AXI4 A3.2.1). A closed channel drives valid low downstream and ready low
// upstream; requests wait in the bridge's CDC FIFOs. W beats pass once their burst's AW has
// been presented downstream (a count of AWs presented downstream whose last W beat has not
// passed), so a W beat that arrives before its AW waits with it and never enters the
// interconnect while its AW is held; B and R always pass, so transactions accepted before
// the gate closed complete. waiting_o: an AW or AR held at the closed gate, or, while stop_i
// is high, presented below the gate and not accepted (the gate cannot close behind it).
// Latency: zero (combinational ANDs of registers and the AW valid); the gate closes one
// cycle after stop_i rises at the earliest and opens one cycle after it falls; it resets
// closed. closed_o and waiting_o are registers.
module nj_power_host_gate #(
    // AWs presented downstream whose last W beat has not passed: one presented and not yet
    // accepted, those in the interconnect's input slice, and those it counts as outstanding
    // (an AW stays counted until its B, which follows its last W beat).
    parameter  int unsigned MaxWOwed = 1 + nj_pkg::AxiSliceDepth + nj_pkg::AxiIcMaxTxn,
    localparam int unsigned CntWidth = $clog2(MaxWOwed + 1)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // control
    input  logic                stop_i,
    output logic                closed_o,   // AW and AR both held
    output logic                waiting_o,  // an AW or AR waits at the closed gate
    // from the host bridge (manager face)
    input  nj_pkg::nj_axi_req_t up_req_i,
    output nj_pkg::nj_axi_rsp_t up_rsp_o,
    // to the narrow interconnect
    output nj_pkg::nj_axi_req_t dn_req_o,
    input  nj_pkg::nj_axi_rsp_t dn_rsp_i
);

  if (MaxWOwed < 1) begin : gen_max_check
    $error("nj_power_host_gate: MaxWOwed must be at least 1");
  end

  logic                aw_block_q;
  logic                ar_block_q;
  logic                aw_block_d;
  logic                ar_block_d;
  logic                waiting_d;
  logic                waiting_q;
  // W ordering: an AW presented downstream and not accepted at the last edge (the same AW
  // is still presented); AWs presented downstream whose last W beat has not passed.
  logic                aw_pending_q;
  logic                aw_first;
  logic                w_open;
  logic                w_last_fire;
  logic [CntWidth-1:0] w_owed_q;

  // A channel may close when nothing is presented on it or the presentation is accepted now.
  always_comb begin : proc_block_next
    aw_block_d = stop_i && (aw_block_q || !dn_req_o.aw_valid || dn_rsp_i.aw_ready);
    ar_block_d = stop_i && (ar_block_q || !dn_req_o.ar_valid || dn_rsp_i.ar_ready);
  end

  // Waiting: a request held at the closed gate, or, while the stop is high, one presented
  // below the gate and not accepted. The gate cannot close behind the latter, and what
  // stalls it may itself wait for the stop to drop (a host AR queued in the interconnect
  // behind a LAUNCH read that the DMA launch stop holds), so it counts as activity too.
  always_comb begin : proc_waiting_next
    waiting_d = (aw_block_q && up_req_i.aw_valid) || (ar_block_q && up_req_i.ar_valid) ||
        (stop_i && dn_req_o.aw_valid && !dn_rsp_i.aw_ready) ||
        (stop_i && dn_req_o.ar_valid && !dn_rsp_i.ar_ready);
  end

  // Reset closed: the power controller leaves reset with the stop high (STOPPED); with the
  // stop low after the release the gate opens one cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_block_regs
    if (!rst_ni) begin
      aw_block_q <= 1'b1;
      ar_block_q <= 1'b1;
      waiting_q  <= 1'b0;
    end else begin
      aw_block_q <= aw_block_d;
      ar_block_q <= ar_block_d;
      waiting_q  <= waiting_d;
    end
  end

  // A W beat may pass while an AW presented downstream still owes W beats, or in the first
  // cycle of an AW's presentation downstream (its burst's W beats may go with it).
  assign aw_first    = up_req_i.aw_valid && !aw_block_q && !aw_pending_q;
  assign w_open      = (w_owed_q != '0) || aw_first;
  assign w_last_fire = up_req_i.w_valid && w_open && dn_rsp_i.w_ready && up_req_i.w.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_w_regs
    if (!rst_ni) begin
      aw_pending_q <= 1'b0;
      w_owed_q     <= '0;
    end else begin
      aw_pending_q <= up_req_i.aw_valid && !aw_block_q && !dn_rsp_i.aw_ready;
      w_owed_q     <= w_owed_q + CntWidth'(aw_first) - CntWidth'(w_last_fire);
    end
  end

  always_comb begin : proc_gate
    dn_req_o          = up_req_i;
    dn_req_o.aw_valid = up_req_i.aw_valid && !aw_block_q;
    dn_req_o.ar_valid = up_req_i.ar_valid && !ar_block_q;
    dn_req_o.w_valid  = up_req_i.w_valid && w_open;
    up_rsp_o          = dn_rsp_i;
    up_rsp_o.aw_ready = dn_rsp_i.aw_ready && !aw_block_q;
    up_rsp_o.ar_ready = dn_rsp_i.ar_ready && !ar_block_q;
    up_rsp_o.w_ready  = dn_rsp_i.w_ready && w_open;
  end

  assign closed_o  = aw_block_q && ar_block_q;
  assign waiting_o = waiting_q;

endmodule
