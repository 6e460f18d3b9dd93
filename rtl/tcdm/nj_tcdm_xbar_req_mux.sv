// nj_tcdm_xbar_req_mux: request mux of one TCDM bank in the crossbar.
//
// Combinational one-hot AND-OR mux of the requests of all ports under the bank's grant
// vector (s0); the result goes to the bank input register. sel_i is one-hot or zero (zero
// gives an all-zero request). Every bank uses an identical instance.
module nj_tcdm_xbar_req_mux #(
    parameter int unsigned NumPorts = 41
) (
    // Grant vector of the bank, one-hot or zero
    input  logic                 [NumPorts-1:0] sel_i,
    // Requests of all ports
    input  nj_pkg::nj_tcdm_req_t [NumPorts-1:0] port_req_i,
    // Granted request
    output nj_pkg::nj_tcdm_req_t                req_o
);

  localparam int unsigned ReqBits = $bits(nj_pkg::nj_tcdm_req_t);

  always_comb begin : proc_mux
    req_o = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      req_o = req_o | (port_req_i[p] & {ReqBits{sel_i[p]}});
    end
  end

endmodule
