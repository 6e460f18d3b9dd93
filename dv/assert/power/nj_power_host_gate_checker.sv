// nj_power_host_gate_checker: assertions bound into nj_power_host_gate.
//
// No AW or AR handshake passes a closed channel; a valid presented downstream stays until
// its handshake (the gate never withdraws it); with stop low the gate is transparent after
// one cycle.
module nj_power_host_gate_checker (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                stop_i,
    input logic                aw_block_i,
    input logic                ar_block_i,
    input nj_pkg::nj_axi_req_t dn_req_i,
    input nj_pkg::nj_axi_rsp_t dn_rsp_i,
    input nj_pkg::nj_axi_req_t up_req_i
);

  a_aw_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_block_i |-> !dn_req_i.aw_valid)
  else $error("power host gate: AW passed a closed gate");
  a_ar_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_block_i |-> !dn_req_i.ar_valid)
  else $error("power host gate: AR passed a closed gate");
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dn_req_i.aw_valid && !dn_rsp_i.aw_ready |=> dn_req_i.aw_valid)
  else $error("power host gate: AW valid withdrawn");
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dn_req_i.ar_valid && !dn_rsp_i.ar_ready |=> dn_req_i.ar_valid)
  else $error("power host gate: AR valid withdrawn");
  a_open_without_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      stop_i
  ) |-> !aw_block_i && !ar_block_i)
  else $error("power host gate: closed without a stop");
  a_w_passes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dn_req_i.w_valid == up_req_i.w_valid)
  else $error("power host gate: W held");

  c_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) aw_block_i && up_req_i.aw_valid);

endmodule
