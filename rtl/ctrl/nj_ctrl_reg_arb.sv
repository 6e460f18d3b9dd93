// nj_ctrl_reg_arb: round-robin arbitration of the register accesses of the hart ports and the
// host port into the generated register block's passthrough interface.
//
// A requester holds req_valid_i with a stable request until gnt_o (one cycle); it has at most
// one access in flight, so responses are routed by requester index without a queue. The
// winner is loaded into an issue register that drives the register block; the grant is given
// only when the issue register is empty or is being accepted, so one access can start per cycle.
// Latency: grant in cycle t, register-block access in t+1 (later if it stalls a write behind a
// read); write response in the access cycle, read response one cycle after it (the block
// registers its read data). rsp_valid_o is combinational from the block's acknowledgements;
// requesters register it. Writes to the per-hart entries of harts at or above NumHarts are
// issued with no byte enable, so they change nothing and answer without error.
module nj_ctrl_reg_arb #(
    parameter int unsigned NumReq   = 2,
    parameter int unsigned NumHarts = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Requesters
    input  logic                                [NumReq-1:0] req_valid_i,
    input  nj_ctrl_pkg::nj_ctrl_reg_req_t       [NumReq-1:0] req_i,
    output logic                                [NumReq-1:0] gnt_o,
    output logic                                [NumReq-1:0] rsp_valid_o,
    output nj_ctrl_pkg::nj_ctrl_reg_rsp_t                    rsp_o,

    // Register block passthrough interface
    output logic                                    cpuif_req_o,
    output logic                                    cpuif_req_is_wr_o,
    output logic [nj_ctrl_pkg::RegAddrWidth-1:0]    cpuif_addr_o,
    output logic [nj_ctrl_pkg::RegDataWidth-1:0]    cpuif_wr_data_o,
    output logic [nj_ctrl_pkg::RegDataWidth-1:0]    cpuif_wr_biten_o,
    input  logic                                    cpuif_req_stall_wr_i,
    input  logic                                    cpuif_req_stall_rd_i,
    input  logic                                    cpuif_rd_ack_i,
    input  logic                                    cpuif_rd_err_i,
    input  logic [nj_ctrl_pkg::RegDataWidth-1:0]    cpuif_rd_data_i,
    input  logic                                    cpuif_wr_ack_i,
    input  logic                                    cpuif_wr_err_i
);

  localparam int unsigned IdxWidth = (NumReq <= 2) ? 1 : $clog2(NumReq);

  if (NumReq < 2) begin : gen_check_num_req
    $error("nj_ctrl_reg_arb: NumReq must be at least 2");
  end

  typedef logic [IdxWidth-1:0] req_idx_t;

  logic [NumReq-1:0] arb_gnt;
  req_idx_t arb_gnt_idx;
  logic arb_gnt_valid;

  logic iss_valid_q;
  logic iss_valid_d;
  req_idx_t iss_id_q;
  nj_ctrl_pkg::nj_ctrl_reg_req_t iss_req_q;
  logic iss_accept;
  logic iss_free;
  logic iss_take;

  req_idx_t rd_id_q;

  nj_rr_arbiter #(
      .NumReq(NumReq)
  ) u_arbiter (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_valid_i),
      .advance_i  (iss_take),
      .gnt_o      (arb_gnt),
      .gnt_idx_o  (arb_gnt_idx),
      .gnt_valid_o(arb_gnt_valid)
  );

  // The register block stalls a write that follows a read by one cycle so that responses
  // stay in order; the issue register then holds the write.
  always_comb begin
    iss_accept = iss_valid_q &&
                 !(iss_req_q.we ? cpuif_req_stall_wr_i : cpuif_req_stall_rd_i);
    iss_free = !iss_valid_q || iss_accept;
    iss_take = arb_gnt_valid && iss_free;
    gnt_o = iss_free ? arb_gnt : '0;
  end

  always_comb begin
    iss_valid_d = iss_valid_q;
    if (iss_accept) begin
      iss_valid_d = 1'b0;
    end
    if (iss_take) begin
      iss_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_valid_q <= 1'b0;
    end else begin
      iss_valid_q <= iss_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (iss_take) begin
      iss_id_q  <= arb_gnt_idx;
      iss_req_q <= req_i[arb_gnt_idx];
      if (nj_ctrl_pkg::absent_hart_entry(
              req_i[arb_gnt_idx].addr[nj_ctrl_pkg::RegAddrWidth-1:2], NumHarts
          )) begin
        iss_req_q.be <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (iss_accept && !iss_req_q.we) begin
      rd_id_q <= iss_id_q;
    end
  end

  // Register block request from the issue register.
  always_comb begin
    cpuif_req_o       = iss_valid_q;
    cpuif_req_is_wr_o = iss_req_q.we;
    cpuif_addr_o      = iss_req_q.addr;
    cpuif_wr_data_o   = iss_req_q.wdata;
    for (int unsigned b = 0; b < nj_ctrl_pkg::RegBeWidth; b++) begin
      cpuif_wr_biten_o[8*b+:8] = {8{iss_req_q.be[b]}};
    end
  end

  // Responses: a write is acknowledged in its access cycle, a read one cycle later; the
  // block never acknowledges both in one cycle.
  always_comb begin
    rsp_valid_o = '0;
    if (cpuif_wr_ack_i) begin
      rsp_valid_o[iss_id_q] = 1'b1;
    end
    if (cpuif_rd_ack_i) begin
      rsp_valid_o[rd_id_q] = 1'b1;
    end
    rsp_o.rdata = cpuif_rd_ack_i ? cpuif_rd_data_i : '0;
    rsp_o.err   = cpuif_rd_ack_i ? cpuif_rd_err_i : cpuif_wr_err_i;
  end

endmodule
