// nj_dma_tb_tcdm: TCDM model for the DMA unit bench: Lanes independent 64-bit ports in the
// protocol of the TCDM port chapter, over one byte memory.
//
// Grant: combinational from req_valid, allowed per lane and cycle with +tcdm_gnt=<percent>
// (default 70; 100 gives no contention), with an occasional stall of up to 20 cycles per lane
// (+tcdm_stall=<percent per cycle>, default 2), so a conflict on one lane stalls only that lane.
// Response: exactly Latency cycles after the grant, never back-pressured, read data of the
// word before the write of the same grant. A word address beyond Bytes answers err = 1, as do
// reads of words marked uncorrectable (mark_uncorrectable). Checks: request payload stable
// while req_valid waits for gnt, no atomic operations, write byte enables not all zero.
module nj_dma_tb_tcdm #(
    parameter int unsigned Lanes = 8,
    parameter int unsigned Bytes = 131072,
    parameter int unsigned Latency = 2
) (
    input logic clk_i,
    input logic rst_ni,
    // DMA lanes
    input logic [Lanes-1:0] req_valid_i,
    input nj_pkg::nj_tcdm_req_t [Lanes-1:0] req_i,
    output logic [Lanes-1:0] gnt_o,
    output nj_pkg::nj_tcdm_rsp_t [Lanes-1:0] rsp_o
);
  localparam int unsigned Words = Bytes / 8;

  logic [7:0] mem[Bytes];
  bit uncorrectable[int unsigned];
  int unsigned gnt_percent = 70;
  int unsigned stall_percent = 2;
  int unsigned errors = 0;
  longint unsigned grants[Lanes];
  longint unsigned waits[Lanes];
  logic [Lanes-1:0] allow;
  int unsigned stall_left[Lanes];
  nj_pkg::nj_tcdm_rsp_t pipe[Latency][Lanes];
  nj_pkg::nj_tcdm_req_t prev_req[Lanes];
  logic [Lanes-1:0] prev_wait;

  initial begin
    void'($value$plusargs("tcdm_gnt=%d", gnt_percent));
    void'($value$plusargs("tcdm_stall=%d", stall_percent));
    for (int l = 0; l < Lanes; l++) begin
      grants[l] = 0;
      waits[l] = 0;
      stall_left[l] = 0;
    end
  end

  function automatic void error(string msg);
    errors++;
    if (errors <= 10) $display("TCDM ERROR: %s (time %0t)", msg, $time);
  endfunction

  function automatic void mark_uncorrectable(int unsigned word);
    uncorrectable[word] = 1;
  endfunction

  function automatic void clear_uncorrectable();
    uncorrectable.delete();
  endfunction

  function automatic logic [63:0] read_word(int unsigned word);
    logic [63:0] d;
    for (int i = 0; i < 8; i++) d[8*i+:8] = mem[word*8+i];
    return d;
  endfunction

  assign gnt_o = req_valid_i & allow;

  for (genvar l = 0; l < Lanes; l++) begin : gen_rsp
    assign rsp_o[l] = pipe[Latency-1][l];
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Latency; s++) for (int l = 0; l < Lanes; l++) pipe[s][l] <= '0;
      allow <= '0;
      prev_wait <= '0;
    end else begin
      for (int s = Latency - 1; s > 0; s--)
      for (int l = 0; l < Lanes; l++) pipe[s][l] <= pipe[s-1][l];
      for (int l = 0; l < Lanes; l++) begin
        nj_pkg::nj_tcdm_rsp_t r;
        r = '0;
        // Handshake checks.
        if (prev_wait[l] && !req_valid_i[l])
          error($sformatf("lane %0d: req dropped before gnt", l));
        if (prev_wait[l] && req_valid_i[l] && req_i[l] != prev_req[l]) begin
          error($sformatf("lane %0d: request changed while waiting for gnt", l));
        end
        if (req_valid_i[l] && gnt_o[l]) begin
          int unsigned w;
          grants[l]++;
          w = int'(req_i[l].addr);
          if (req_i[l].amo != nj_pkg::TcdmAmoNone) error($sformatf("lane %0d: atomic request", l));
          if (req_i[l].we && req_i[l].be == '0)
            error($sformatf("lane %0d: write without byte enables", l));
          r.valid = 1'b1;
          if (w >= Words) begin
            r.err = 1'b1;
          end else begin
            r.rdata = read_word(w);
            if (!req_i[l].we && uncorrectable.exists(w)) r.err = 1'b1;
            if (req_i[l].we) begin
              for (int b = 0; b < 8; b++) if (req_i[l].be[b]) mem[w*8+b] = req_i[l].wdata[8*b+:8];
            end
          end
        end else if (req_valid_i[l]) begin
          waits[l]++;
        end
        pipe[0][l] <= r;
        prev_wait[l] <= req_valid_i[l] && !gnt_o[l];
        prev_req[l] <= req_i[l];
        // Grant pattern of the next cycle.
        if (stall_left[l] > 0) begin
          stall_left[l]--;
          allow[l] <= 1'b0;
        end else if ($urandom_range(99) < stall_percent) begin
          stall_left[l] = $urandom_range(20, 1);
          allow[l] <= 1'b0;
        end else begin
          allow[l] <= ($urandom_range(99) < gnt_percent);
        end
      end
    end
  end
endmodule
