// nj_rr_arbiter: round-robin arbiter.
//
// Combinational one-hot grant among req_i; the lowest-numbered request at or above the
// priority pointer wins, wrapping to the lowest-numbered request. The priority register
// moves past the winner only when advance_i is high (the grant was used), so a grant that
// is not taken keeps its priority. After reset requester 0 has the highest priority.
// gnt_valid_o is high when any request is present.
// Latency: zero (grant in the request cycle).
module nj_rr_arbiter #(
    parameter int unsigned NumReq = 2,
    localparam int unsigned IdxWidth = (NumReq > 1) ? $clog2(NumReq) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [  NumReq-1:0] req_i,
    input  logic                advance_i,
    output logic [  NumReq-1:0] gnt_o,
    output logic [IdxWidth-1:0] gnt_idx_o,
    output logic                gnt_valid_o
);

  if (NumReq < 1) begin : gen_num_req_check
    $error("nj_rr_arbiter: NumReq must be at least 1");
  end

  // mask_q[i] is set for requesters strictly above the last winner (thermometer code).
  logic [NumReq-1:0] mask_q;
  logic [NumReq-1:0] mask_d;
  logic [NumReq-1:0] req_masked;
  logic [NumReq-1:0] gnt_masked;
  logic [NumReq-1:0] gnt_unmasked;
  logic              any_masked;

  assign req_masked = req_i & mask_q;
  assign any_masked = |req_masked;

  // Lowest set bit of each vector: x & -x is a carry chain; the explicit prefix OR keeps
  // the structure a log-depth tree after synthesis.
  always_comb begin : proc_find_first
    logic seen_masked;
    logic seen_unmasked;
    seen_masked   = 1'b0;
    seen_unmasked = 1'b0;
    for (int unsigned i = 0; i < NumReq; i++) begin
      gnt_masked[i]   = req_masked[i] && !seen_masked;
      gnt_unmasked[i] = req_i[i] && !seen_unmasked;
      seen_masked     = seen_masked || req_masked[i];
      seen_unmasked   = seen_unmasked || req_i[i];
    end
  end

  assign gnt_o = any_masked ? gnt_masked : gnt_unmasked;
  assign gnt_valid_o = |req_i;

  always_comb begin : proc_gnt_idx
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < NumReq; i++) begin
      if (gnt_o[i]) begin
        gnt_idx_o = gnt_idx_o | IdxWidth'(i);
      end
    end
  end

  // Next priority: every requester above the winner.
  always_comb begin : proc_mask_next
    logic above;
    above  = 1'b0;
    mask_d = '0;
    for (int unsigned i = 0; i < NumReq; i++) begin
      mask_d[i] = above;
      above     = above || gnt_o[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_mask_reg
    if (!rst_ni) begin
      mask_q <= '0;
    end else if (advance_i && gnt_valid_o) begin
      mask_q <= mask_d;
    end
  end

endmodule
