// nj_stream_gs_mem: shared TCDM memory model of the gather/scatter bench (Ports masters).
//
// One word array behind Ports master ports. Each port grants a presented request in the
// same cycle with probability gnt_pct percent and answers exactly two cycles after the
// grant (reads and writes). Words marked with set_err answer err (reads return garbage,
// writes are not performed); word addresses beyond the implemented TCDM answer err. Writes
// of one cycle apply in port order; reads see the memory before the cycle's writes.
module nj_stream_gs_mem #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    parameter int unsigned Ports = 2
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                 [Ports-1:0] req_valid_i,
    input  nj_pkg::nj_tcdm_req_t [Ports-1:0] req_i,
    output logic                 [Ports-1:0] gnt_o,
    output nj_pkg::nj_tcdm_rsp_t [Ports-1:0] rsp_o
);

  localparam int unsigned Words = Cfg.TcdmBytes / 8;

  typedef struct packed {
    logic        valid;
    logic [63:0] rdata;
    logic        err;
  } pipe_t;

  logic [63:0] mem[Words];
  bit err_word[Words];
  int unsigned gnt_pct = 100;
  logic [Ports-1:0] allow_q;
  pipe_t [Ports-1:0] p1_q;
  pipe_t [Ports-1:0] p2_q;

  // Random draws of this model, from a generator of its own (nj_tb_rand_pkg).
  nj_tb_rand_pkg::nj_tb_rand rng;
  initial rng = new($sformatf("%m"));

  assign gnt_o = req_valid_i & allow_q;

  function automatic void clear_err();
    for (int i = 0; i < Words; i++) err_word[i] = 1'b0;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allow_q <= '0;
      p1_q <= '0;
      p2_q <= '0;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        allow_q[p] <= (rng.urange(99) < gnt_pct);
        p1_q[p].valid <= gnt_o[p];
        if (gnt_o[p]) begin
          if (int'(req_i[p].addr) >= Words || err_word[req_i[p].addr]) begin
            p1_q[p].err   <= 1'b1;
            p1_q[p].rdata <= rng.next64();
          end else begin
            p1_q[p].err   <= 1'b0;
            p1_q[p].rdata <= mem[req_i[p].addr];
            if (req_i[p].we) begin
              for (int b = 0; b < 8; b++) begin
                if (req_i[p].be[b]) mem[req_i[p].addr][b*8+:8] <= req_i[p].wdata[b*8+:8];
              end
            end
          end
        end
      end
      p2_q <= p1_q;
    end
  end

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      rsp_o[p].valid   = p2_q[p].valid;
      rsp_o[p].rdata   = p2_q[p].rdata;
      rsp_o[p].err     = p2_q[p].err;
      rsp_o[p].sc_fail = 1'b0;
    end
  end

endmodule
