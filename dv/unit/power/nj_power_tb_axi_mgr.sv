// nj_power_tb_axi_mgr: AXI4 manager of the power bench.
//
// Directed accesses: cmd_valid_i with cmd_write_i, cmd_addr_i, cmd_wdata_i (held until
// cmd_done_o); one 64-bit single-beat transaction, cmd_done_o pulses at its B or R handshake
// with cmd_rdata_o and cmd_resp_o. Random traffic (rand_en_i): INCR bursts of 1 to 4 64-bit
// beats inside a 256-byte window at addr_base_i, up to four writes and four reads
// outstanding, one ID (responses in order). At most one of AW (with its W burst) and AR is
// issued at a time; valid is held until ready; W beats may have gaps; B and R ready are
// random (bp_pct_i percent low). Everything is dropped at reset. Handshakes are evaluated at
// the rising edge with the values before it.
`timescale 1ns / 1ps
module nj_power_tb_axi_mgr (
    input  logic                clk_i,
    input  logic                rst_ni,
    // traffic control
    input  logic                rand_en_i,
    input  logic [31:0]         addr_base_i,
    input  int unsigned         issue_pct_i,
    input  int unsigned         bp_pct_i,
    // directed access
    input  logic                cmd_valid_i,
    input  logic                cmd_write_i,
    input  logic [31:0]         cmd_addr_i,
    input  logic [63:0]         cmd_wdata_i,
    output logic                cmd_done_o,
    output logic [63:0]         cmd_rdata_o,
    output nj_pkg::nj_axi_resp_e cmd_resp_o,
    // port
    output nj_pkg::nj_axi_req_t req_o,
    input  nj_pkg::nj_axi_rsp_t rsp_i,
    // state
    output int unsigned         outstanding_o
);
  import nj_pkg::*;

  localparam int unsigned MaxOut = 4;

  // Random draws of this model, from a generator of its own (nj_tb_rand_pkg).
  nj_tb_rand_pkg::nj_tb_rand rng;
  initial rng = new($sformatf("%m"));

  bit          wr_directed_q[$];
  bit          rd_directed_q[$];
  int unsigned w_beats_left;
  bit          cmd_taken;
  bit          cmd_done_q;

  assign cmd_done_o    = cmd_done_q;
  assign outstanding_o = wr_directed_q.size() + rd_directed_q.size();

  function automatic nj_axi_ax_t make_ax(logic [31:0] addr, int unsigned len);
    nj_axi_ax_t ax;
    ax       = '0;
    ax.id    = 8'h1;
    ax.addr  = addr;
    ax.len   = 8'(len);
    ax.size  = 3'd3;
    ax.burst = AxiBurstIncr;
    return ax;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin : proc_mgr
    if (!rst_ni) begin
      req_o <= '0;
      wr_directed_q.delete();
      rd_directed_q.delete();
      w_beats_left = 0;
      cmd_taken    = 1'b0;
      cmd_done_q <= 1'b0;
      cmd_rdata_o <= '0;
      cmd_resp_o <= AxiRespOkay;
    end else begin
      automatic bit aw_busy = req_o.aw_valid && !rsp_i.aw_ready;
      automatic bit ar_busy = req_o.ar_valid && !rsp_i.ar_ready;
      cmd_done_q <= 1'b0;
      if (!cmd_valid_i) cmd_taken = 1'b0;
      // Handshakes of the cycle that ends now.
      if (req_o.aw_valid && rsp_i.aw_ready) req_o.aw_valid <= 1'b0;
      if (req_o.ar_valid && rsp_i.ar_ready) req_o.ar_valid <= 1'b0;
      if (req_o.w_valid && rsp_i.w_ready) begin
        w_beats_left--;
        req_o.w_valid <= 1'b0;
      end
      if ((w_beats_left != 0) && !(req_o.w_valid && !rsp_i.w_ready)) begin
        if (rng.urange(99) >= 20) begin
          req_o.w_valid     <= 1'b1;
          req_o.w.data      <= rng.next64();
          req_o.w.strb      <= '1;
          req_o.w.last      <= (w_beats_left == 1);
        end
      end
      if (rsp_i.b_valid && req_o.b_ready) begin
        if (wr_directed_q.size() == 0) begin
          $display("ERROR t=%0t: %m: B without an outstanding write", $time);
        end else if (wr_directed_q.pop_front()) begin
          cmd_done_q <= 1'b1;
          cmd_resp_o <= rsp_i.b.resp;
        end
      end
      if (rsp_i.r_valid && req_o.r_ready && rsp_i.r.last) begin
        if (rd_directed_q.size() == 0) begin
          $display("ERROR t=%0t: %m: R without an outstanding read", $time);
        end else if (rd_directed_q.pop_front()) begin
          cmd_done_q  <= 1'b1;
          cmd_rdata_o <= rsp_i.r.data;
          cmd_resp_o  <= rsp_i.r.resp;
        end
      end
      req_o.b_ready <= (rng.urange(99) >= bp_pct_i);
      req_o.r_ready <= (rng.urange(99) >= bp_pct_i);
      // New transaction: only with nothing presented (an AW waits for its W burst too).
      if (!aw_busy && !ar_busy && !req_o.aw_valid && !req_o.ar_valid && (w_beats_left == 0) &&
          !req_o.w_valid) begin
        if (cmd_valid_i && !cmd_taken) begin
          cmd_taken = 1'b1;
          if (cmd_write_i) begin
            req_o.aw_valid <= 1'b1;
            req_o.aw       <= make_ax(cmd_addr_i, 0);
            req_o.w_valid  <= 1'b1;
            req_o.w.data   <= cmd_wdata_i;
            req_o.w.strb   <= '1;
            req_o.w.last   <= 1'b1;
            w_beats_left = 1;
            wr_directed_q.push_back(1'b1);
          end else begin
            req_o.ar_valid <= 1'b1;
            req_o.ar       <= make_ax(cmd_addr_i, 0);
            rd_directed_q.push_back(1'b1);
          end
        end else if (rand_en_i && !cmd_valid_i && (rng.urange(99) < issue_pct_i)) begin
          automatic int unsigned len = rng.urange(3);
          automatic logic [31:0] addr = addr_base_i + 32'(rng.urange(27) * 8);
          if (rng.urange(1) && (wr_directed_q.size() < MaxOut)) begin
            req_o.aw_valid <= 1'b1;
            req_o.aw       <= make_ax(addr, len);
            w_beats_left = len + 1;
            wr_directed_q.push_back(1'b0);
          end else if (rd_directed_q.size() < MaxOut) begin
            req_o.ar_valid <= 1'b1;
            req_o.ar       <= make_ax(addr, len);
            rd_directed_q.push_back(1'b0);
          end
        end
      end
    end
  end

endmodule
