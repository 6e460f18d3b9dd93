// nj_core_complex_dport_mux_checker: assertions bound into nj_core_complex_dport_mux.
//
// The select is one-hot whenever the shared port requests and zero otherwise; grants and
// response valids go to at most one master; a presented request that is not granted keeps
// its master and its payload in the next cycle (the port's request is stable until granted);
// a single request gets the port; two requests without a lock go to the master not granted
// last (the core after reset).
module nj_core_complex_dport_mux_checker (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 core_req_valid_i,
    input logic                 fp_req_valid_i,
    input logic [1:0]           sel_i,
    input logic                 port_req_valid_i,
    input nj_pkg::nj_tcdm_req_t port_req_i,
    input logic                 port_gnt_i,
    input logic                 core_gnt_i,
    input logic                 fp_gnt_i,
    input logic                 core_rsp_valid_i,
    input logic                 fp_rsp_valid_i
);

  // Reset seen: the properties hold once the checker has seen its reset asserted. A reset
  // net that starts low has no falling edge, so the flops it resets (and this checker's
  // own state) keep random initial values up to the first clock edge, where a reset net
  // driven by a synchronizer flop may still show its random initial high value. A reset
  // never seen asserted while its clock runs fails the rst_seen assertion (never disabled).
  logic rst_seen_q;
  initial rst_seen_q = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin : proc_rst_seen
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  a_rst_seen :
  assert property (@(posedge clk_i) disable iff (1'b0)
      rst_ni && !rst_seen_q |=> !rst_ni || rst_seen_q)
  else
    $error("nj_core_complex_dport_mux_checker: rst_ni high at two clock edges and never asserted");

  // Checker state: a lock from the last cycle and the master granted last.
  logic locked_q;
  logic last_gnt_fp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_model
    if (!rst_ni) begin
      locked_q      <= 1'b0;
      last_gnt_fp_q <= 1'b1;
    end else begin
      locked_q <= port_req_valid_i && !port_gnt_i;
      if (port_req_valid_i && port_gnt_i) begin
        last_gnt_fp_q <= sel_i[1];
      end
    end
  end

  a_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    (core_req_valid_i != fp_req_valid_i) |-> sel_i == {fp_req_valid_i, core_req_valid_i})
  else $error("dport mux: a single request did not get the port");

  a_tie_alternates :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    core_req_valid_i && fp_req_valid_i && !locked_q |->
      sel_i == (last_gnt_fp_q ? 2'b01 : 2'b10))
  else $error("dport mux: a tie went to the master granted last");

  a_sel_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) port_req_valid_i ? $onehot(
      sel_i
  ) : (sel_i == '0))
  else $error("dport mux: select %b not one-hot for a request", sel_i);

  a_gnt_onehot0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $onehot0(
      {core_gnt_i, fp_gnt_i}
  ))
  else $error("dport mux: both masters granted");

  a_gnt_follows_sel :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    {fp_gnt_i, core_gnt_i} == (port_gnt_i ? sel_i : 2'b00))
  else $error("dport mux: grant routed to the unselected master");

  a_rsp_onehot0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $onehot0(
      {core_rsp_valid_i, fp_rsp_valid_i}
  ))
  else $error("dport mux: a response routed to both masters");

  a_lock :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    port_req_valid_i && !port_gnt_i |=> port_req_valid_i && (sel_i == $past(
      sel_i
  )) && (port_req_i == $past(
      port_req_i
  )))
  else $error("dport mux: an ungranted request changed master or payload");

endmodule
