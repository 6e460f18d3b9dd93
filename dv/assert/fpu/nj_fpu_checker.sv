// nj_fpu_checker: concurrent assertions on nj_fpu, attached by nj_fpu_bind.
//
// Request and result handshakes (payload stable while valid waits for ready; the request
// as the units see it, after late forwarding), the output queue never pushed while full,
// one write per cycle into it, one-hot unit results in the shared pipelined write slot,
// credits within the queue depth, tags unique among operations in flight, exactly one
// result per accepted operation (a result carries the tag of an operation in flight, which
// it retires), busy_o equal to "an operation is in flight", and a bound on the wait for a
// result while the output is not back-pressured, and the registered stream push strobes
// equal to the decode of the valid output's tag.
module nj_fpu_checker #(
    parameter int unsigned OutDepth = 6,
    parameter int unsigned CountBits = 3,
    parameter int unsigned MaxWait = 100,
    parameter int unsigned NumStreams = 3
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    // ports of nj_fpu
    input logic                                 in_valid_i,
    input logic                                 in_ready_o,
    input logic                                 out_valid_o,
    input logic                                 out_ready_i,
    input nj_fp_pkg::nj_fpu_rsp_t               out_rsp_o,
    input logic                                 busy_o,
    input logic [NumStreams-1:0]                out_strm_push_o,
    // internal signals
    input nj_fp_pkg::nj_fpu_req_t               in_req,
    input logic                                 queue_push,
    input logic                                 queue_push_ready,
    input logic                                 pipe_push,
    input logic                                 div_push,
    input logic                                 fma_valid_s3,
    input logic                                 noncomp_valid_s3,
    input logic                                 conv_valid_s3,
    input logic                 [CountBits-1:0] credit_used_q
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
  else $error("nj_fpu_checker: rst_ni high at two clock edges and never asserted");

  localparam int unsigned NumTags = 1 << nj_fp_pkg::FpuTagWidth;
  localparam int unsigned WaitBits = $clog2(MaxWait + 1);
  localparam logic [WaitBits-1:0] WaitLimit = WaitBits'(MaxWait);
  localparam logic [CountBits-1:0] CreditLimit = CountBits'(OutDepth);

  logic accept;
  logic retire;
  logic [NumTags-1:0] in_flight_q;
  logic [NumTags-1:0] in_flight_d;
  logic [WaitBits-1:0] wait_count_q;

  assign accept = in_valid_i && in_ready_o;
  assign retire = out_valid_o && out_ready_i;

  always_comb begin : proc_in_flight_next
    in_flight_d = in_flight_q;
    if (retire) in_flight_d[out_rsp_o.tag] = 1'b0;
    if (accept) in_flight_d[in_req.tag] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_in_flight
    if (!rst_ni) begin
      in_flight_q  <= '0;
      wait_count_q <= '0;
    end else begin
      in_flight_q <= in_flight_d;
      if (retire || (in_flight_q == '0)) wait_count_q <= '0;
      else if (out_ready_i && (wait_count_q != WaitLimit)) begin
        wait_count_q <= wait_count_q + 1'b1;
      end
    end
  end

  // Handshakes.
  a_in_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_req
  ))
  else $error("nj_fpu: request changed or dropped while waiting for in_ready_o");

  // The registered write-stream push strobes equal the valid-qualified decode of the tag.
  logic [NumStreams-1:0] strm_push_exp;
  always_comb begin : proc_strm_push_exp
    for (int unsigned k = 0; k < NumStreams; k++) begin
      strm_push_exp[k] = out_valid_o && (out_rsp_o.tag[6:5] == nj_fpss_pkg::DestStream) &&
          (out_rsp_o.tag[1:0] == 2'(k));
    end
  end
  a_strm_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      out_strm_push_o == strm_push_exp)
  else $error("nj_fpu: stream push strobes differ from the output tag");

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_rsp_o
  ))
  else $error("nj_fpu: result changed or dropped under back-pressure");

  // Output queue and write slot.
  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      queue_push |-> queue_push_ready)
  else $error("nj_fpu: push into a full output queue");

  a_one_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) !(pipe_push && div_push))
  else $error("nj_fpu: divider and pipeline write the queue in the same cycle");

  a_slot_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $onehot0(
      {fma_valid_s3, noncomp_valid_s3, conv_valid_s3}
  ) && (pipe_push == (fma_valid_s3 || noncomp_valid_s3 || conv_valid_s3)))
  else $error("nj_fpu: pipelined unit results collide or miss their slot");

  a_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      credit_used_q <= CreditLimit)
  else $error("nj_fpu: more credits used than output queue entries");

  // Tags and results.
  a_tag_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      accept |-> !in_flight_q[in_req.tag] || (retire && (out_rsp_o.tag == in_req.tag)))
  else $error("nj_fpu: tag %0d accepted while in flight", in_req.tag);

  a_result_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      out_valid_o |-> in_flight_q[out_rsp_o.tag])
  else $error("nj_fpu: result with tag %0d of no operation in flight", out_rsp_o.tag);

  a_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      busy_o == (in_flight_q != '0))
  else $error("nj_fpu: busy_o disagrees with the operations in flight");

  a_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) wait_count_q < WaitLimit)
  else $error("nj_fpu: no result for %0d cycles of out_ready_i", MaxWait);

endmodule
