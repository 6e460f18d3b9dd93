// nj_stream_port_mux: TCDM port of a stream unit shared with its neighbour's index fetches.
//
// The port carries the requests of its own unit and, while that unit is idle, the index
// fetches of the neighbour unit (the unit whose partner this unit is). lent_q, a register,
// selects the source of the request and of the grant, so the mux adds one select level with
// an early select, and a presented request never changes before its grant: lent_q is set
// only while the own unit reports port_busy_i = 0 (nothing presented, nothing outstanding)
// and cleared only when no lend request is presented and lend_ok_o is 0 (the neighbour
// loads a lend request only in a cycle with lend_ok_o = 1, so none appears after the clear).
// The own unit's job always comes first: once it is busy lend_ok_o falls within a cycle and
// the port returns at the next cycle without a lend request. A two-stage record of grants
// (TCDM latency 2) routes rsp.valid; the response data go to both masters unchanged.
// Latency: requests and grants pass through (combinational); rsp.valid routed by registers.
module nj_stream_port_mux (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // own unit
    input  logic                 own_req_valid_i,
    input  nj_pkg::nj_tcdm_req_t own_req_i,
    output logic                 own_gnt_o,
    output nj_pkg::nj_tcdm_rsp_t own_rsp_o,
    input  logic                 own_port_busy_i,
    // neighbour's index fetches
    input  logic                 lend_req_valid_i,
    input  nj_pkg::nj_tcdm_req_t lend_req_i,
    output logic                 lend_gnt_o,
    output nj_pkg::nj_tcdm_rsp_t lend_rsp_o,
    output logic                 lend_ok_o,
    // TCDM port
    output logic                 port_req_valid_o,
    output nj_pkg::nj_tcdm_req_t port_req_o,
    input  logic                 port_gnt_i,
    input  nj_pkg::nj_tcdm_rsp_t port_rsp_i
);

  logic       lent_q;
  logic       lent_d;
  logic       lend_ok_q;
  logic       lend_ok_d;
  logic [1:0] lend_rec_q;

  // Lend state: taken while the own unit is idle; given back when the own unit is busy and
  // no lend request is presented or about to be loaded.
  always_comb begin : proc_lent_next
    lent_d = lent_q;
    if (!lent_q && !own_port_busy_i) begin
      lent_d = 1'b1;
    end
    if (lent_q && own_port_busy_i && !lend_req_valid_i && !lend_ok_q) begin
      lent_d = 1'b0;
    end
    lend_ok_d = lent_d && !own_port_busy_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_lent_regs
    if (!rst_ni) begin
      lent_q <= 1'b0;
      lend_ok_q <= 1'b0;
      lend_rec_q <= '0;
    end else begin
      lent_q <= lent_d;
      lend_ok_q <= lend_ok_d;
      lend_rec_q <= {lend_rec_q[0], port_gnt_i && lent_q};
    end
  end

  assign port_req_valid_o = lent_q ? lend_req_valid_i : own_req_valid_i;
  assign port_req_o = lent_q ? lend_req_i : own_req_i;
  assign own_gnt_o = port_gnt_i && !lent_q;
  assign lend_gnt_o = port_gnt_i && lent_q;
  assign lend_ok_o = lend_ok_q;

  always_comb begin : proc_rsp_route
    own_rsp_o = port_rsp_i;
    lend_rsp_o = port_rsp_i;
    own_rsp_o.valid = port_rsp_i.valid && !lend_rec_q[1];
    lend_rsp_o.valid = port_rsp_i.valid && lend_rec_q[1];
  end

endmodule
