// nj_core_scoreboard: integer register scoreboard for late results.
//
// One busy bit per register and a count of outstanding entries (at most Depth). alloc_i
// sets the busy bit of alloc_rd_i when a late-result instruction commits in execute;
// release_i clears release_rd_i when the late write-back writes it (or a sync response
// discards it). x0 is never busy and neither allocates nor releases. The WAW stall in
// decode keeps one entry per register, so the register number names the entry. full_o and
// the busy bits are registered (the count includes this cycle's updates at the next edge).
module nj_core_scoreboard #(
    parameter int unsigned Depth = 8
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    // allocation from execute
    input  logic        alloc_i,
    input  logic [ 4:0] alloc_rd_i,
    // release from the late write-back
    input  logic        release_i,
    input  logic [ 4:0] release_rd_i,
    // state
    output logic [31:0] busy_o,      // busy bit per register
    output logic        full_o,      // Depth entries outstanding
    output logic        empty_o      // nothing outstanding
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  if (Depth < 1) begin : gen_depth_check
    $error("nj_core_scoreboard: Depth must be at least 1");
  end

  logic [          31:0] busy_q;
  logic [          31:0] busy_d;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_d;
  logic                  alloc_valid;
  logic                  release_valid;

  assign alloc_valid = alloc_i && (alloc_rd_i != 5'd0);
  assign release_valid = release_i && (release_rd_i != 5'd0);

  always_comb begin : proc_busy_next
    busy_d = busy_q;
    if (release_valid) begin
      busy_d[release_rd_i] = 1'b0;
    end
    if (alloc_valid) begin
      busy_d[alloc_rd_i] = 1'b1;
    end
    busy_d[0] = 1'b0;
  end

  always_comb begin : proc_count_next
    count_d = count_q;
    if (alloc_valid && !release_valid) begin
      count_d = count_q + 1'b1;
    end else if (!alloc_valid && release_valid) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_regs
    if (!rst_ni) begin
      busy_q  <= '0;
      count_q <= '0;
    end else begin
      busy_q  <= busy_d;
      count_q <= count_d;
    end
  end

  assign busy_o = busy_q;
  assign full_o = (count_q == CountWidth'(Depth));
  assign empty_o = (count_q == '0);

endmodule
