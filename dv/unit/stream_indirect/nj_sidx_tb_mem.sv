// nj_sidx_tb_mem: banked TCDM model of the indirect-stream bench (Ports master ports).
//
// Word-interleaved banks (Cfg.TcdmBanks, bank = word address mod banks) with one access per
// bank and cycle: among the ports that present a request to a bank and are allowed in this
// cycle (each port with probability gnt_pct percent, drawn per cycle), the bank grants one,
// round robin per bank, so requests wait for random delays and for bank conflicts. Every
// granted request is answered exactly two cycles after its grant (reads and writes), with
// the word read at the grant. Words marked with set_err answer err (reads return garbage;
// a full write heals the word, a partial write is not performed and answers err); word
// addresses beyond the implemented TCDM answer err. rsp_we_o marks write acknowledgements.
// Reset clears the response pipeline and the arbiters (the contents are kept).
module nj_sidx_tb_mem #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    parameter int unsigned Ports = 3
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // TCDM subordinate side, one per master port
    input  logic                 req_valid_i[Ports],
    input  nj_pkg::nj_tcdm_req_t req_i      [Ports],
    output logic                 gnt_o      [Ports],
    output nj_pkg::nj_tcdm_rsp_t rsp_o      [Ports],
    // bench side band
    output logic                 rsp_we_o   [Ports]
);

  localparam int unsigned Words = Cfg.TcdmBytes / 8;
  localparam int unsigned Banks = Cfg.TcdmBanks;

  typedef struct packed {
    logic        valid;
    logic        we;
    logic [63:0] rdata;
    logic        err;
  } pipe_t;

  logic [63:0] mem[Words];
  bit err_word[Words];
  int unsigned gnt_pct = 100;
  int unsigned grants[Ports] = '{default: 0};
  int unsigned conflicts = 0;
  logic allow_q[Ports];
  int rr_q[Banks];
  pipe_t p1_q[Ports];
  pipe_t p2_q[Ports];
  // Random draws of this model, from a generator of its own (nj_tb_rand_pkg).
  nj_tb_rand_pkg::nj_tb_rand rng;
  initial rng = new($sformatf("%m"));

  function automatic int unsigned bank_of(logic [15:0] addr);
    return int'(addr) % Banks;
  endfunction

  // Bank arbitration: combinational over the presented requests (the grant is the only
  // combinational path back to a master, as in the crossbar).
  always_comb begin
    for (int p = 0; p < Ports; p++) gnt_o[p] = 1'b0;
    for (int b = 0; b < Banks; b++) begin
      for (int k = 0; k < Ports; k++) begin
        int p;
        p = (rr_q[b] + k) % Ports;
        if (req_valid_i[p] && allow_q[p] && bank_of(req_i[p].addr) == b) begin
          gnt_o[p] = 1'b1;
          break;
        end
      end
    end
  end

  function automatic void fill(int unsigned seed);
    for (int i = 0; i < Words; i++) begin
      mem[i] = {$urandom(seed + i * 7 + 1), $urandom(seed ^ (i * 13 + 5))};
      err_word[i] = 1'b0;
    end
  endfunction

  function automatic void set_err(int unsigned idx, bit value);
    err_word[idx] = value;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < Ports; p++) begin
        allow_q[p] <= 1'b0;
        p1_q[p] <= '0;
        p2_q[p] <= '0;
      end
      for (int b = 0; b < Banks; b++) rr_q[b] <= 0;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        allow_q[p] <= (rng.urange(99) < gnt_pct);
        p1_q[p].valid <= req_valid_i[p] && gnt_o[p];
        if (req_valid_i[p] && !gnt_o[p] && allow_q[p]) conflicts <= conflicts + 1;
        if (req_valid_i[p] && gnt_o[p]) begin
          grants[p] <= grants[p] + 1;
          rr_q[bank_of(req_i[p].addr)] <= (p + 1) % Ports;
          p1_q[p].we <= req_i[p].we;
          if (int'(req_i[p].addr) >= Words) begin
            p1_q[p].err   <= 1'b1;
            p1_q[p].rdata <= rng.next64();
          end else if (err_word[req_i[p].addr] && !(req_i[p].we && req_i[p].be == 8'hff)) begin
            p1_q[p].err   <= 1'b1;
            p1_q[p].rdata <= rng.next64();
          end else begin
            p1_q[p].err   <= 1'b0;
            p1_q[p].rdata <= mem[req_i[p].addr];
            if (req_i[p].we) begin
              err_word[req_i[p].addr] = 1'b0;
              for (int b = 0; b < 8; b++) begin
                if (req_i[p].be[b]) mem[req_i[p].addr][b*8+:8] <= req_i[p].wdata[b*8+:8];
              end
            end
          end
        end
        p2_q[p] <= p1_q[p];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      rsp_o[p].valid   = p2_q[p].valid;
      rsp_o[p].rdata   = p2_q[p].rdata;
      rsp_o[p].err     = p2_q[p].err;
      rsp_o[p].sc_fail = 1'b0;
      rsp_we_o[p]      = p2_q[p].valid && p2_q[p].we;
    end
  end

endmodule
