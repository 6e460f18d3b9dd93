// nj_stream_tb_mem: TCDM memory model of the stream unit bench (one master port).
//
// Grants a presented request in the same cycle with probability gnt_pct percent (so grants
// come after random delays), answers exactly two cycles after each grant (reads and writes),
// and answers err for words marked with set_err (reads return garbage, writes are not
// performed) and for word addresses beyond the implemented TCDM. Partial writes apply the
// byte enables. rsp_we_o tells the bench which responses acknowledge writes. The response
// pipeline is cleared by reset, as the crossbar drops nothing but the master forgets it.
module nj_stream_tb_mem #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // TCDM subordinate side
    input  logic                 req_valid_i,
    input  nj_pkg::nj_tcdm_req_t req_i,
    output logic                 gnt_o,
    output nj_pkg::nj_tcdm_rsp_t rsp_o,
    // bench side band
    output logic                 rsp_we_o
);

  localparam int unsigned Words = Cfg.TcdmBytes / 8;

  typedef struct packed {
    logic        valid;
    logic        we;
    logic [63:0] rdata;
    logic        err;
  } pipe_t;

  logic [63:0] mem[Words];
  bit err_word[Words];
  int unsigned gnt_pct = 100;
  int unsigned grants = 0;
  logic allow_q;
  pipe_t p1_q;
  pipe_t p2_q;

  // Random draws of this model, from a generator of its own (nj_tb_rand_pkg).
  nj_tb_rand_pkg::nj_tb_rand rng;
  initial rng = new($sformatf("%m"));

  assign gnt_o = req_valid_i && allow_q;

  function automatic void fill(int unsigned seed);
    int unsigned s;
    s = seed;
    for (int i = 0; i < Words; i++) begin
      mem[i] = {$urandom(s + i * 7 + 1), $urandom(s ^ (i * 13 + 5))};
      err_word[i] = 1'b0;
    end
  endfunction

  function automatic void set_err(int unsigned idx, bit value);
    err_word[idx] = value;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allow_q  <= 1'b0;
      p1_q     <= '0;
      p2_q     <= '0;
    end else begin
      allow_q <= (rng.urange(99) < gnt_pct);
      p1_q.valid <= req_valid_i && gnt_o;
      if (req_valid_i && gnt_o) begin
        grants <= grants + 1;
        p1_q.we <= req_i.we;
        if (int'(req_i.addr) >= Words) begin
          p1_q.err   <= 1'b1;
          p1_q.rdata <= rng.next64();
        end else if (err_word[req_i.addr]) begin
          p1_q.err   <= 1'b1;
          p1_q.rdata <= rng.next64();
        end else begin
          p1_q.err   <= 1'b0;
          p1_q.rdata <= mem[req_i.addr];
          if (req_i.we) begin
            for (int b = 0; b < 8; b++) begin
              if (req_i.be[b]) mem[req_i.addr][b*8+:8] <= req_i.wdata[b*8+:8];
            end
          end
        end
      end
      p2_q <= p1_q;
    end
  end

  assign rsp_o.valid   = p2_q.valid;
  assign rsp_o.rdata   = p2_q.rdata;
  assign rsp_o.err     = p2_q.err;
  assign rsp_o.sc_fail = 1'b0;
  assign rsp_we_o      = p2_q.valid && p2_q.we;

endmodule
