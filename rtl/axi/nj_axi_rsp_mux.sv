// nj_axi_rsp_mux: B and R return path of the narrow AXI4 interconnect.
//
// Per subordinate an input register slice on B and on R (registered b_ready, r_ready);
// per manager a round-robin arbiter among the subordinates whose response ID names the
// manager in bits [AxiIdWidth-1:IdLowWidth], and an output register slice on B and on R.
// The manager field of the ID is cleared on the way out. An R burst holds its grant until
// the beat with last, so beats of two subordinates never interleave at a manager.
// mgr_b_fire_o and mgr_r_last_fire_o pulse when a B, or the last R beat of a burst,
// enters a manager's output slice (the interconnect's outstanding counters use them).
// Latency: two cycles. Throughput: one beat per cycle per manager.
module nj_axi_rsp_mux #(
    parameter int unsigned NumMgr = 3,
    parameter int unsigned NumSub = 5,
    parameter int unsigned IdLowWidth = 5
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // subordinate side
    input  logic               [NumSub-1:0] sub_b_valid_i,
    output logic               [NumSub-1:0] sub_b_ready_o,
    input  nj_pkg::nj_axi_b_t  [NumSub-1:0] sub_b_i,
    input  logic               [NumSub-1:0] sub_r_valid_i,
    output logic               [NumSub-1:0] sub_r_ready_o,
    input  nj_pkg::nj_axi_r_t  [NumSub-1:0] sub_r_i,
    // manager side
    output logic               [NumMgr-1:0] mgr_b_valid_o,
    input  logic               [NumMgr-1:0] mgr_b_ready_i,
    output nj_pkg::nj_axi_b_t  [NumMgr-1:0] mgr_b_o,
    output logic               [NumMgr-1:0] mgr_r_valid_o,
    input  logic               [NumMgr-1:0] mgr_r_ready_i,
    output nj_pkg::nj_axi_r_t  [NumMgr-1:0] mgr_r_o,
    // completion pulses per manager
    output logic               [NumMgr-1:0] mgr_b_fire_o,
    output logic               [NumMgr-1:0] mgr_r_last_fire_o
);

  import nj_pkg::*;

  localparam int unsigned SubIdxWidth = (NumSub > 1) ? $clog2(NumSub) : 1;
  localparam int unsigned MgrFieldWidth = AxiIdWidth - IdLowWidth;

  if ((NumMgr < 1) || ((1 << MgrFieldWidth) < NumMgr)) begin : gen_param_check
    $error("nj_axi_rsp_mux: the ID manager field cannot name every manager");
  end

  typedef logic [SubIdxWidth-1:0] sub_idx_t;

  // ---------------------------------------------------------------------------------------
  // Subordinate input slices
  // ---------------------------------------------------------------------------------------
  logic      [NumSub-1:0]              in_b_valid;
  logic      [NumSub-1:0]              in_b_ready;
  nj_axi_b_t [NumSub-1:0]              in_b;
  logic      [NumSub-1:0]              in_r_valid;
  logic      [NumSub-1:0]              in_r_ready;
  nj_axi_r_t [NumSub-1:0]              in_r;
  // Grants of manager m's arbiters over the subordinates.
  logic      [NumMgr-1:0][NumSub-1:0] b_gnt;
  logic      [NumMgr-1:0][NumSub-1:0] r_gnt;
  logic      [NumMgr-1:0]              b_accept;
  logic      [NumMgr-1:0]              r_accept;

  for (genvar s = 0; s < NumSub; s++) begin : gen_sub
    nj_skid_buffer #(
        .data_t(nj_axi_b_t)
    ) u_b_in (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (sub_b_valid_i[s]),
        .in_ready_o (sub_b_ready_o[s]),
        .in_data_i  (sub_b_i[s]),
        .out_valid_o(in_b_valid[s]),
        .out_ready_i(in_b_ready[s]),
        .out_data_o (in_b[s])
    );

    nj_skid_buffer #(
        .data_t(nj_axi_r_t)
    ) u_r_in (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (sub_r_valid_i[s]),
        .in_ready_o (sub_r_ready_o[s]),
        .in_data_i  (sub_r_i[s]),
        .out_valid_o(in_r_valid[s]),
        .out_ready_i(in_r_ready[s]),
        .out_data_o (in_r[s])
    );

    always_comb begin : proc_ready
      in_b_ready[s] = 1'b0;
      in_r_ready[s] = 1'b0;
      for (int unsigned m = 0; m < NumMgr; m++) begin
        in_b_ready[s] = in_b_ready[s] || (b_accept[m] && b_gnt[m][s]);
        in_r_ready[s] = in_r_ready[s] || (r_accept[m] && r_gnt[m][s]);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Per manager: arbitration and output slices
  // ---------------------------------------------------------------------------------------
  for (genvar m = 0; m < NumMgr; m++) begin : gen_mgr
    logic     [NumSub-1:0] b_req;
    sub_idx_t              b_gnt_idx;
    logic                  b_gnt_valid;
    logic                  b_slice_ready;
    nj_axi_b_t             b_out;
    logic     [NumSub-1:0] r_req;
    logic     [NumSub-1:0] r_req_open;
    sub_idx_t              r_gnt_idx;
    logic                  r_gnt_valid;
    logic                  r_slice_ready;
    nj_axi_r_t             r_out;
    // An R burst in progress keeps its subordinate until its last beat.
    logic                  r_lock_q;
    sub_idx_t              r_lock_idx_q;

    for (genvar s = 0; s < NumSub; s++) begin : gen_req
      assign b_req[s] = in_b_valid[s] &&
                        (in_b[s].id[AxiIdWidth-1:IdLowWidth] == MgrFieldWidth'(m));
      assign r_req_open[s] = in_r_valid[s] &&
                             (in_r[s].id[AxiIdWidth-1:IdLowWidth] == MgrFieldWidth'(m));
      assign r_req[s] = r_req_open[s] && (!r_lock_q || (r_lock_idx_q == sub_idx_t'(s)));
    end

    nj_rr_arbiter #(
        .NumReq(NumSub)
    ) u_b_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (b_req),
        .advance_i  (b_accept[m]),
        .gnt_o      (b_gnt[m]),
        .gnt_idx_o  (b_gnt_idx),
        .gnt_valid_o(b_gnt_valid)
    );

    assign b_accept[m] = b_gnt_valid && b_slice_ready;
    assign mgr_b_fire_o[m] = b_accept[m];

    always_comb begin : proc_b_out
      b_out    = in_b[b_gnt_idx];
      b_out.id = {MgrFieldWidth'(0), in_b[b_gnt_idx].id[IdLowWidth-1:0]};
    end

    nj_skid_buffer #(
        .data_t(nj_axi_b_t)
    ) u_b_out (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (b_gnt_valid),
        .in_ready_o (b_slice_ready),
        .in_data_i  (b_out),
        .out_valid_o(mgr_b_valid_o[m]),
        .out_ready_i(mgr_b_ready_i[m]),
        .out_data_o (mgr_b_o[m])
    );

    nj_rr_arbiter #(
        .NumReq(NumSub)
    ) u_r_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (r_req),
        .advance_i  (r_accept[m] && in_r[r_gnt_idx].last),
        .gnt_o      (r_gnt[m]),
        .gnt_idx_o  (r_gnt_idx),
        .gnt_valid_o(r_gnt_valid)
    );

    assign r_accept[m] = r_gnt_valid && r_slice_ready;
    assign mgr_r_last_fire_o[m] = r_accept[m] && in_r[r_gnt_idx].last;

    always_ff @(posedge clk_i or negedge rst_ni) begin : proc_r_lock
      if (!rst_ni) begin
        r_lock_q     <= 1'b0;
        r_lock_idx_q <= '0;
      end else if (r_accept[m]) begin
        r_lock_q     <= !in_r[r_gnt_idx].last;
        r_lock_idx_q <= r_gnt_idx;
      end
    end

    always_comb begin : proc_r_out
      r_out    = in_r[r_gnt_idx];
      r_out.id = {MgrFieldWidth'(0), in_r[r_gnt_idx].id[IdLowWidth-1:0]};
    end

    nj_skid_buffer #(
        .data_t(nj_axi_r_t)
    ) u_r_out (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (r_gnt_valid),
        .in_ready_o (r_slice_ready),
        .in_data_i  (r_out),
        .out_valid_o(mgr_r_valid_o[m]),
        .out_ready_i(mgr_r_ready_i[m]),
        .out_data_o (mgr_r_o[m])
    );
  end

endmodule
