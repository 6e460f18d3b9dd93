// nj_ctrl_wake: run levels, wake interrupts, EOC done bits and the host interrupt events.
//
// WAKE and WAKE_IRQ_CLEAR are write-only fields of the register block whose write strobe
// (swmod) comes in the write cycle W, before the new value is stored; the strobe is delayed
// one cycle and the stored mask is used in W+1, so run, wake_irq and done change at the end of
// W+1. An EOC write sets done at the end of W. A set and a clear of the same bit at one clock
// edge leave it set (program order: a clear acts one cycle later than a set written before).
// Host events: eoc when "all done" (RUN not empty and every running hart done) becomes true,
// dma and err from the registered cluster events; sticky until IRQ_CLEAR; the outputs are
// IRQ_STATUS and IRQ_ENABLE registered once more.
module nj_ctrl_wake #(
    parameter int unsigned NumHarts = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Register block fields
    input logic                      wake_write_i,       // WAKE written (swmod)
    input logic [NumHarts-1:0]       wake_mask_i,        // WAKE stored mask
    input logic                      wake_clear_write_i, // WAKE_IRQ_CLEAR written (swmod)
    input logic [NumHarts-1:0]       wake_clear_mask_i,  // WAKE_IRQ_CLEAR stored mask
    input logic [NumHarts-1:0]       eoc_write_i,        // EOC[h] written (swmod)
    input logic [nj_ctrl_pkg::NumIrqs-1:0] irq_clear_i,  // IRQ_CLEAR pulses
    input logic [nj_ctrl_pkg::NumIrqs-1:0] irq_enable_i, // IRQ_ENABLE

    // Cluster interrupt sources (registered events)
    input logic dma_done_i,
    input logic err_event_i,

    // State
    output logic [NumHarts-1:0]              run_o,
    output logic [NumHarts-1:0]              wake_irq_o,
    output logic [NumHarts-1:0]              done_o,
    output logic [nj_ctrl_pkg::NumIrqs-1:0]  irq_status_o,
    output logic [nj_ctrl_pkg::NumIrqs-1:0]  irq_o        // eoc, dma, err to the SoC
);

  if (NumHarts < 1 || NumHarts > nj_ctrl_pkg::MapHarts) begin : gen_check_num_harts
    $error("nj_ctrl_wake: NumHarts must be 1 to 8");
  end

  logic wake_write_q;
  logic wake_clear_write_q;
  logic [NumHarts-1:0] wake_apply;
  logic [NumHarts-1:0] wake_clear_apply;

  logic [NumHarts-1:0] run_q;
  logic [NumHarts-1:0] run_d;
  logic [NumHarts-1:0] wake_irq_q;
  logic [NumHarts-1:0] wake_irq_d;
  logic [NumHarts-1:0] done_q;
  logic [NumHarts-1:0] done_d;

  logic all_done;
  logic all_done_q;
  logic [nj_ctrl_pkg::NumIrqs-1:0] irq_event;
  logic [nj_ctrl_pkg::NumIrqs-1:0] irq_status_q;
  logic [nj_ctrl_pkg::NumIrqs-1:0] irq_status_d;
  logic [nj_ctrl_pkg::NumIrqs-1:0] irq_q;

  always_comb begin
    wake_apply = wake_write_q ? wake_mask_i : '0;
    wake_clear_apply = wake_clear_write_q ? wake_clear_mask_i : '0;
  end

  // Run is set by WAKE and cleared only by reset; a running hart named in WAKE gets its wake
  // interrupt instead.
  always_comb begin
    run_d = run_q | wake_apply;
    wake_irq_d = (wake_irq_q & ~wake_clear_apply) | (wake_apply & run_q);
    done_d = (done_q & ~wake_apply) | eoc_write_i;
  end

  always_comb begin
    all_done = (run_q != '0) && ((run_q & ~done_q) == '0);
    irq_event = '0;
    irq_event[nj_ctrl_pkg::IrqEoc] = all_done && !all_done_q;
    irq_event[nj_ctrl_pkg::IrqDma] = dma_done_i;
    irq_event[nj_ctrl_pkg::IrqErr] = err_event_i;
    irq_status_d = (irq_status_q & ~irq_clear_i) | irq_event;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_write_q <= 1'b0;
      wake_clear_write_q <= 1'b0;
      run_q <= '0;
      wake_irq_q <= '0;
      done_q <= '0;
      all_done_q <= 1'b0;
      irq_status_q <= '0;
      irq_q <= '0;
    end else begin
      wake_write_q <= wake_write_i;
      wake_clear_write_q <= wake_clear_write_i;
      run_q <= run_d;
      wake_irq_q <= wake_irq_d;
      done_q <= done_d;
      all_done_q <= all_done;
      irq_status_q <= irq_status_d;
      irq_q <= irq_status_q & irq_enable_i;
    end
  end

  always_comb begin
    run_o = run_q;
    wake_irq_o = wake_irq_q;
    done_o = done_q;
    irq_status_o = irq_status_q;
    irq_o = irq_q;
  end

endmodule
