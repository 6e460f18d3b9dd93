// nj_tcdm_bank_scrub: scrub sequencer of one TCDM bank.
//
// Two kinds of work: a sweep read of the next row (one per step_i while enable_i; a step
// that arrives while the previous one is still pending is dropped), and the repair of one
// queued row (queued by the bank when a read corrected a single-bit error and nothing wrote
// the word back; a row queued while the entry is full is dropped, the sweep finds it). A
// repair goes first. issue_o takes a bank cycle that the crossbar did not grant (idle_i,
// which already excludes cycles held by a merge) and sends the work into the bank's input
// register in that cycle. Work that found no idle cycle for wait_i cycles (0 counts as 1)
// raises claim_o (a register) for the bank's busy output, so the crossbar grants nothing in
// that bank and the work issues then, or at the latest two cycles later when a merge was in
// flight: a pending access waits at most wait_i + 2 cycles. sweep_wrap_o pulses when the
// sweep read of the last row issues. hold_i (memory initialization, MBIST) issues nothing.
module nj_tcdm_bank_scrub #(
    parameter int unsigned Words = 512,
    localparam int unsigned RowWidth = $clog2(Words)
) (
    input logic clk_i,
    input logic rst_ni,

    // Control
    input logic        enable_i,  // SCRUB_CTRL.enable
    input logic        step_i,    // interval elapsed: one sweep read per bank
    input logic [15:0] wait_i,    // SCRUB_WAIT
    input logic        hold_i,    // initialization or MBIST

    // Repair queue push from the bank's s2
    input logic                repair_push_i,
    input logic [RowWidth-1:0] repair_row_i,

    // Issue into the bank
    input  logic                idle_i,          // no grant and no merge in this cycle
    output logic                claim_o,         // hold the crossbar off this bank
    output logic                issue_o,         // work enters the input register
    output logic                issue_repair_o,  // the work is a repair (else a sweep read)
    output logic [RowWidth-1:0] issue_row_o,
    output logic                sweep_wrap_o     // the last row's sweep read issued
);

  if ((Words < 2) || ((Words & (Words - 1)) != 0)) begin : gen_words_check
    $error("nj_tcdm_bank_scrub: Words must be a power of two");
  end

  logic                step_pending_q;
  logic                repair_valid_q;
  logic [RowWidth-1:0] repair_row_q;
  logic [RowWidth-1:0] sweep_row_q;
  logic [15:0]         wait_q;
  logic                claim_q;
  logic                work;
  logic                issue;
  logic                issue_sweep;
  logic                wait_done;

  assign work = (repair_valid_q || step_pending_q) && !hold_i;
  assign issue = work && idle_i;
  assign issue_sweep = issue && !repair_valid_q;
  assign wait_done = (wait_q + 16'd1 >= wait_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_step
    if (!rst_ni) begin
      step_pending_q <= 1'b0;
    end else if (!enable_i) begin
      step_pending_q <= 1'b0;
    end else if (step_i) begin
      step_pending_q <= 1'b1;
    end else if (issue_sweep) begin
      step_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_sweep_row
    if (!rst_ni) begin
      sweep_row_q <= '0;
    end else if (issue_sweep) begin
      sweep_row_q <= sweep_row_q + RowWidth'(1);
    end
  end

  // The entry frees in its issue cycle; a push in that cycle takes the entry.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_repair_valid
    if (!rst_ni) begin
      repair_valid_q <= 1'b0;
    end else if (repair_push_i && (!repair_valid_q || issue)) begin
      repair_valid_q <= 1'b1;
    end else if (issue) begin
      repair_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin : proc_repair_row
    if (repair_push_i && (!repair_valid_q || issue)) begin
      repair_row_q <= repair_row_i;
    end
  end

  // Wait for an idle cycle, then claim one.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_wait
    if (!rst_ni) begin
      wait_q  <= '0;
      claim_q <= 1'b0;
    end else if (!work || issue) begin
      wait_q  <= '0;
      claim_q <= 1'b0;
    end else if (!claim_q) begin
      if (wait_done) begin
        claim_q <= 1'b1;
      end else begin
        wait_q <= wait_q + 16'd1;
      end
    end
  end

  assign claim_o = claim_q;
  assign issue_o = issue;
  assign issue_repair_o = repair_valid_q;
  assign issue_row_o = repair_valid_q ? repair_row_q : sweep_row_q;
  assign sweep_wrap_o = issue_sweep && (sweep_row_q == '1);

endmodule
