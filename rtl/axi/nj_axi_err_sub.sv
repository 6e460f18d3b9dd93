// nj_axi_err_sub: AXI4 subordinate that answers every burst with DECERR.
//
// Write: one AW is held at a time; its W beats are accepted and discarded up to the beat
// with last, then B (AW ID, DECERR) is presented; the next AW is accepted once B is taken.
// Read: one AR is held at a time and answered with len + 1 R beats (AR ID, data 0,
// DECERR), last on the final beat; the next AR is accepted after the last beat is taken.
// Reads and writes are independent. Every output leaves a register.
// Throughput: one write burst per len + 3 cycles, one read burst per len + 2 cycles.
module nj_axi_err_sub (
    input  logic                clk_i,
    input  logic                rst_ni,
    // AXI4 subordinate port
    input  nj_pkg::nj_axi_req_t axi_req_i,
    output nj_pkg::nj_axi_rsp_t axi_rsp_o
);

  import nj_pkg::*;

  typedef logic [AxiIdWidth-1:0] id_t;

  // Write side: an AW is held (wr_busy_q) until its B is taken; W beats pass while no B
  // is pending.
  logic wr_busy_q;
  logic wr_busy_d;
  logic b_valid_q;
  logic b_valid_d;
  id_t  wr_id_q;
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign aw_fire = axi_req_i.aw_valid && !wr_busy_q;
  assign w_fire = axi_req_i.w_valid && wr_busy_q && !b_valid_q;
  assign b_fire = b_valid_q && axi_req_i.b_ready;

  always_comb begin : proc_wr_next
    wr_busy_d = wr_busy_q;
    b_valid_d = b_valid_q;
    if (aw_fire) begin
      wr_busy_d = 1'b1;
    end
    if (w_fire && axi_req_i.w.last) begin
      b_valid_d = 1'b1;
    end
    if (b_fire) begin
      b_valid_d = 1'b0;
      wr_busy_d = 1'b0;
    end
  end

  // Read side: rd_busy_q while beats remain; rd_left_q counts the beats after the current
  // one, rd_last_q marks the final beat.
  logic       rd_busy_q;
  logic       rd_busy_d;
  logic [7:0] rd_left_q;
  logic [7:0] rd_left_d;
  logic       rd_last_q;
  logic       rd_last_d;
  id_t        rd_id_q;
  logic       ar_fire;
  logic       r_fire;

  assign ar_fire = axi_req_i.ar_valid && !rd_busy_q;
  assign r_fire = rd_busy_q && axi_req_i.r_ready;

  always_comb begin : proc_rd_next
    rd_busy_d = rd_busy_q;
    rd_left_d = rd_left_q;
    rd_last_d = rd_last_q;
    if (ar_fire) begin
      rd_busy_d = 1'b1;
      rd_left_d = axi_req_i.ar.len;
      rd_last_d = (axi_req_i.ar.len == 8'd0);
    end else if (r_fire) begin
      rd_left_d = rd_left_q - 8'd1;
      rd_last_d = (rd_left_q == 8'd1);
      if (rd_last_q) begin
        rd_busy_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ctrl_regs
    if (!rst_ni) begin
      wr_busy_q <= 1'b0;
      b_valid_q <= 1'b0;
      rd_busy_q <= 1'b0;
      rd_left_q <= '0;
      rd_last_q <= 1'b0;
    end else begin
      wr_busy_q <= wr_busy_d;
      b_valid_q <= b_valid_d;
      rd_busy_q <= rd_busy_d;
      rd_left_q <= rd_left_d;
      rd_last_q <= rd_last_d;
    end
  end

  always_ff @(posedge clk_i) begin : proc_id_regs
    if (aw_fire) begin
      wr_id_q <= axi_req_i.aw.id;
    end
    if (ar_fire) begin
      rd_id_q <= axi_req_i.ar.id;
    end
  end

  always_comb begin : proc_rsp
    axi_rsp_o          = '0;
    axi_rsp_o.aw_ready = !wr_busy_q;
    axi_rsp_o.w_ready  = wr_busy_q && !b_valid_q;
    axi_rsp_o.b_valid  = b_valid_q;
    axi_rsp_o.b.id     = wr_id_q;
    axi_rsp_o.b.resp   = AxiRespDecerr;
    axi_rsp_o.ar_ready = !rd_busy_q;
    axi_rsp_o.r_valid  = rd_busy_q;
    axi_rsp_o.r.id     = rd_id_q;
    axi_rsp_o.r.data   = '0;
    axi_rsp_o.r.resp   = AxiRespDecerr;
    axi_rsp_o.r.last   = rd_last_q;
  end

endmodule
