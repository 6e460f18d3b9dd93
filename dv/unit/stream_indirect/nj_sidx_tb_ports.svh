// Port muxes of the indirect-stream bench's stream ring (included in tb_stream_indirect),
// wired as in the core complex: port p carries unit p's own requests and the index fetches
// of unit (p - 1) mod N, whose partner unit p is.
for (genvar p = 0; p < N; p++) begin : gen_port
  localparam int unsigned Nb = (p + N - 1) % N;  // the unit that lends port p
  nj_stream_port_mux u_mux (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .own_req_valid_i (own_req_valid[p]),
      .own_req_i       (own_req[p]),
      .own_gnt_o       (own_gnt[p]),
      .own_rsp_o       (own_rsp[p]),
      .own_port_busy_i (port_busy[p]),
      .lend_req_valid_i(lend_req_valid[Nb]),
      .lend_req_i      (lend_req[Nb]),
      .lend_gnt_o      (lend_gnt[Nb]),
      .lend_rsp_o      (lend_rsp[Nb]),
      .lend_ok_o       (lend_ok[Nb]),
      .port_req_valid_o(port_req_valid[p]),
      .port_req_o      (port_req[p]),
      .port_gnt_i      (port_gnt[p]),
      .port_rsp_i      (port_rsp[p])
  );
end
