// nj_core_complex_dport_mux: shares the core complex's TCDM data port (port 0) between the
// integer core's LSU and the FP LSU.
//
// Both masters present requests from their own registers. The mux selects one: a request
// that was presented and not granted keeps the port (lock) so the port's request stays
// stable until granted; otherwise the masters alternate (the one not granted last wins a
// tie). gnt is routed to the selected master only. A two-deep record of grants (TCDM
// latency 2) routes each response to the master that was granted two cycles earlier; the
// other master sees no valid. Latency: zero (combinational select and grant routing).
module nj_core_complex_dport_mux (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // integer core LSU
    input  logic                 core_req_valid_i,
    input  nj_pkg::nj_tcdm_req_t core_req_i,
    output logic                 core_gnt_o,
    output nj_pkg::nj_tcdm_rsp_t core_rsp_o,
    // FP LSU
    input  logic                 fp_req_valid_i,
    input  nj_pkg::nj_tcdm_req_t fp_req_i,
    output logic                 fp_gnt_o,
    output nj_pkg::nj_tcdm_rsp_t fp_rsp_o,
    // shared port
    output logic                 port_req_valid_o,
    output nj_pkg::nj_tcdm_req_t port_req_o,
    input  logic                 port_gnt_i,
    input  nj_pkg::nj_tcdm_rsp_t port_rsp_i,
    // one-hot select (checker)
    output logic [1:0]           sel_o
);

  typedef enum logic {
    SelCore = 1'b0,
    SelFp   = 1'b1
  } sel_e;

  logic       lock_q;
  sel_e       lock_sel_q;
  sel_e       prio_q;
  sel_e       sel;
  logic [1:0] rec_valid_q;
  sel_e [1:0] rec_sel_q;

  always_comb begin : proc_select
    if (lock_q) begin
      sel = lock_sel_q;
    end else if (core_req_valid_i && fp_req_valid_i) begin
      sel = prio_q;
    end else if (fp_req_valid_i) begin
      sel = SelFp;
    end else begin
      sel = SelCore;
    end
  end

  assign port_req_valid_o = (sel == SelFp) ? fp_req_valid_i : core_req_valid_i;
  assign port_req_o = (sel == SelFp) ? fp_req_i : core_req_i;
  assign core_gnt_o = port_gnt_i && (sel == SelCore) && core_req_valid_i;
  assign fp_gnt_o = port_gnt_i && (sel == SelFp) && fp_req_valid_i;
  assign sel_o = {port_req_valid_o && (sel == SelFp), port_req_valid_o && (sel == SelCore)};

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_regs
    if (!rst_ni) begin
      lock_q <= 1'b0;
      lock_sel_q <= SelCore;
      prio_q <= SelCore;
      rec_valid_q <= '0;
      rec_sel_q <= {SelCore, SelCore};
    end else begin
      lock_q <= port_req_valid_o && !port_gnt_i;
      lock_sel_q <= sel;
      if (port_req_valid_o && port_gnt_i) begin
        prio_q <= (sel == SelCore) ? SelFp : SelCore;
      end
      rec_valid_q <= {rec_valid_q[0], port_req_valid_o && port_gnt_i};
      rec_sel_q <= {rec_sel_q[0], sel};
    end
  end

  always_comb begin : proc_rsp
    core_rsp_o = port_rsp_i;
    fp_rsp_o = port_rsp_i;
    core_rsp_o.valid = port_rsp_i.valid && rec_valid_q[1] && (rec_sel_q[1] == SelCore);
    fp_rsp_o.valid = port_rsp_i.valid && rec_valid_q[1] && (rec_sel_q[1] == SelFp);
  end

endmodule
