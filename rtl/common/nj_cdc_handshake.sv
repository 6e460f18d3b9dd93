// nj_cdc_handshake: four-phase request/acknowledge crossing of one payload at a time.
//
// The source captures src_data_i on a src_valid_i/src_ready_o transfer and raises its
// request level; the destination sees the synchronized request, presents the payload
// with dst_valid_o until dst_ready_i, then raises its acknowledge level; the source drops
// the request on the synchronized acknowledge, the destination drops the acknowledge on
// the synchronized falling request, and the source is ready again when that is seen.
// The payload register is stable for the whole time the destination samples it.
// Throughput: one transfer per about four synchronizer delays. For low-rate traffic such
// as the debug module interface.
module nj_cdc_handshake #(
    parameter type data_t = logic
) (
    // source domain
    input  logic  src_clk_i,
    input  logic  src_rst_ni,
    input  logic  src_valid_i,
    output logic  src_ready_o,
    input  data_t src_data_i,
    // destination domain
    input  logic  dst_clk_i,
    input  logic  dst_rst_ni,
    output logic  dst_valid_o,
    input  logic  dst_ready_i,
    output data_t dst_data_o
);

  logic  src_req_q;
  logic  src_ack_sync;
  data_t src_data_q;
  logic  dst_req_sync;
  logic  dst_ack_q;
  logic  src_fire;
  logic  dst_fire;

  // ---------------------------------------------------------------------------------------
  // Source domain
  // ---------------------------------------------------------------------------------------
  assign src_ready_o = !src_req_q && !src_ack_sync;
  assign src_fire = src_valid_i && src_ready_o;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin : proc_src_req
    if (!src_rst_ni) begin
      src_req_q <= 1'b0;
    end else if (src_fire) begin
      src_req_q <= 1'b1;
    end else if (src_ack_sync) begin
      src_req_q <= 1'b0;
    end
  end

  always_ff @(posedge src_clk_i) begin : proc_src_data
    if (src_fire) begin
      src_data_q <= src_data_i;
    end
  end

  nj_tech_sync #(
      .Stages    (2),
      .ResetValue(1'b0)
  ) u_ack_sync (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_ack_q),
      .q_o   (src_ack_sync)
  );

  // ---------------------------------------------------------------------------------------
  // Destination domain
  // ---------------------------------------------------------------------------------------
  nj_tech_sync #(
      .Stages    (2),
      .ResetValue(1'b0)
  ) u_req_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_req_q),
      .q_o   (dst_req_sync)
  );

  assign dst_valid_o = dst_req_sync && !dst_ack_q;
  assign dst_fire = dst_valid_o && dst_ready_i;
  assign dst_data_o = src_data_q;

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin : proc_dst_ack
    if (!dst_rst_ni) begin
      dst_ack_q <= 1'b0;
    end else if (dst_fire) begin
      dst_ack_q <= 1'b1;
    end else if (!dst_req_sync) begin
      dst_ack_q <= 1'b0;
    end
  end

endmodule
