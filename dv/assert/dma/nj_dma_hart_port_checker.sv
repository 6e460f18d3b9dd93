// nj_dma_hart_port_checker: one hart's peripheral port into the DMA front end.
//
// The hart's request is held with a stable payload until ready; a response comes only for
// an accepted request and at most one request is in the port at a time (ready low from the
// handshake to the response); the router's request is held until its grant; the ready
// register equals the port's idle state, which the port's own logic uses in its place.
module nj_dma_hart_port_checker (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          periph_req_valid_i,
    input nj_pkg::nj_mem32_req_t         periph_req_i,
    input logic                          periph_req_ready_i,
    input logic                          port_idle_i,
    input logic                          periph_rsp_valid_i,
    input logic                          reg_req_valid_i,
    input nj_ctrl_pkg::nj_ctrl_reg_req_t reg_req_i,
    input logic                          reg_gnt_i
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
  else $error("nj_dma_hart_port_checker: rst_ni high at two clock edges and never asserted");

  nj_dma_handshake_checker #(
      .Width($bits(nj_pkg::nj_mem32_req_t)),
      .Name ("hart port request")
  ) u_req (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(periph_req_valid_i),
      .ready_i(periph_req_ready_i),
      .data_i (periph_req_i)
  );

  nj_dma_handshake_checker #(
      .Width($bits(nj_ctrl_pkg::nj_ctrl_reg_req_t)),
      .Name ("hart port register access")
  ) u_reg (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(reg_req_valid_i),
      .ready_i(reg_gnt_i),
      .data_i (reg_req_i)
  );

  a_ready_is_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      periph_req_ready_i == port_idle_i)
  else $error("dma hart port: ready register differs from the idle state");

  logic busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_busy
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else if (periph_req_valid_i && periph_req_ready_i) begin
      busy_q <= 1'b1;
    end else if (periph_rsp_valid_i) begin
      busy_q <= 1'b0;
    end
  end

  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      periph_rsp_valid_i |-> busy_q)
  else $error("dma hart port: response without a request");

  a_one_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    busy_q && !periph_rsp_valid_i |-> !periph_req_ready_i)
  else $error("dma hart port: ready while a request is in the port");

endmodule
