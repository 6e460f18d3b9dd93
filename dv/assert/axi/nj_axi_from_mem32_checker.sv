// nj_axi_from_mem32_checker: assertions bound into nj_axi_from_mem32.
//
// AXI4 protocol on the manager port (single-beat, size 2, ID = hart index below
// NumHarts); per hart at most MaxOutstanding transactions and only of one direction; no
// B or R for a hart without an outstanding transaction; no B and R for one hart in one
// cycle; no hart response without an accepted request; write and read grants one-hot.
module nj_axi_from_mem32_checker #(
    parameter int unsigned NumHarts       = 8,
    parameter int unsigned MaxOutstanding = 4
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                  [NumHarts-1:0] mem_req_valid_i,
    input logic                  [NumHarts-1:0] mem_req_ready_i,
    input nj_pkg::nj_mem32_rsp_t [NumHarts-1:0] mem_rsp_i,
    input nj_pkg::nj_axi_req_t                  axi_req_i,
    input nj_pkg::nj_axi_rsp_t                  axi_rsp_i,
    input logic                  [NumHarts-1:0] wr_gnt_i,
    input logic                  [NumHarts-1:0] rd_gnt_i
);

  import nj_pkg::*;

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
  else $error("nj_axi_from_mem32_checker: rst_ni high at two clock edges and never asserted");

  nj_axi_protocol_checker #(
      .CheckIdLow(1'b1)
  ) u_port (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (axi_req_i),
      .rsp_i (axi_rsp_i)
  );

  a_wr_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $onehot0(wr_gnt_i))
  else $error("axi_from_mem32: write grant not one-hot");
  a_rd_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $onehot0(rd_gnt_i))
  else $error("axi_from_mem32: read grant not one-hot");
  a_aw_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    axi_req_i.aw_valid |-> (axi_req_i.aw.len == 8'd0) && (axi_req_i.aw.size == 3'd2) &&
                           (32'(axi_req_i.aw.id) < NumHarts))
  else $error("axi_from_mem32: AW not a single word beat of a hart");
  a_ar_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    axi_req_i.ar_valid |-> (axi_req_i.ar.len == 8'd0) && (axi_req_i.ar.size == 3'd2) &&
                           (32'(axi_req_i.ar.id) < NumHarts))
  else $error("axi_from_mem32: AR not a single word beat of a hart");
  a_b_r_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    axi_rsp_i.b_valid && axi_rsp_i.r_valid |-> (axi_rsp_i.b.id != axi_rsp_i.r.id))
  else $error("axi_from_mem32: B and R for one hart in one cycle");

  // Per hart: outstanding AXI transactions by direction, and accepted hart requests.
  for (genvar h = 0; h < NumHarts; h++) begin : gen_hart
    int unsigned wr_q;
    int unsigned rd_q;
    int unsigned pend_q;
    logic aw_h;
    logic ar_h;
    logic b_h;
    logic r_h;

    assign aw_h = axi_req_i.aw_valid && axi_rsp_i.aw_ready && (axi_req_i.aw.id == 8'(h));
    assign ar_h = axi_req_i.ar_valid && axi_rsp_i.ar_ready && (axi_req_i.ar.id == 8'(h));
    assign b_h = axi_rsp_i.b_valid && (axi_rsp_i.b.id == 8'(h));
    assign r_h = axi_rsp_i.r_valid && (axi_rsp_i.r.id == 8'(h));

    always_ff @(posedge clk_i or negedge rst_ni) begin : proc_cnt
      if (!rst_ni) begin
        wr_q   <= 0;
        rd_q   <= 0;
        pend_q <= 0;
      end else begin
        wr_q   <= wr_q + int'(aw_h) - int'(b_h);
        rd_q   <= rd_q + int'(ar_h) - int'(r_h);
        pend_q <= pend_q + int'(mem_req_valid_i[h] && mem_req_ready_i[h]) -
                  int'(mem_rsp_i[h].valid);
      end
    end

    a_outstanding_max :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
        (wr_q + rd_q) <= MaxOutstanding)
    else $error("axi_from_mem32: more than MaxOutstanding transactions of one hart");
    a_one_direction :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
        (wr_q == 0) || (rd_q == 0))
    else $error("axi_from_mem32: reads and writes of one hart outstanding together");
    a_b_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) b_h |-> (wr_q > 0))
    else $error("axi_from_mem32: B for a hart without outstanding writes");
    a_r_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) r_h |-> (rd_q > 0))
    else $error("axi_from_mem32: R for a hart without outstanding reads");
    a_rsp_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
        mem_rsp_i[h].valid |-> (pend_q > 0))
    else $error("axi_from_mem32: hart response without a request");
  end

endmodule
