// nj_tcdm_ctrl: reliability logic the TCDM banks share.
//
// Memory initialization: from init_rst_ni (power-on reset only; a cluster reset on rst_ni
// alone neither reruns it nor touches the contents) init_o is high and every bank writes
// zero, a valid code word, to row init_row_o, one row per cycle, all banks in parallel, for
// Words cycles; hold_o keeps the crossbar from granting until then and while MBIST is on.
// MBIST: the port is registered here (cycle A: request on the port; A+1: SRAM access of the
// selected bank; A+2: raw read data, muxed; A+3: mbist_rvalid_o with mbist_rdata_o), one
// access per cycle; a bank index at or beyond NumBanks reads zero and writes nothing.
// Initialization pauses while MBIST is enabled. Scrub timer: while cfg_i.scrub_enable and
// nothing holds, scrub_step_o pulses every max(scrub_interval, 1) cycles. A sweep is done
// when every bank has wrapped its row pointer since the last one (status_o.sweep_done).
// Injection: cfg_i.inj_arm arms, the first master write to bank cfg_i.inj_bank takes the
// masks and disarms (inj_used_i), cfg_i.inj_disarm disarms. Outputs are registers.
module nj_tcdm_ctrl #(
    parameter int unsigned NumBanks = 32,
    parameter int unsigned Words = 512,
    localparam int unsigned RowWidth = $clog2(Words)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_rst_ni,

    // Control block
    input  nj_pkg::nj_tcdm_cfg_t    cfg_i,
    output nj_pkg::nj_tcdm_status_t status_o,

    // To and from the banks
    output logic                            hold_o,
    output logic                            init_o,
    output logic [RowWidth-1:0]             init_row_o,
    output logic                            scrub_step_o,
    input  logic [NumBanks-1:0]             sweep_wrap_i,
    input  logic [NumBanks-1:0]             repair_i,
    output logic [NumBanks-1:0]             inj_en_o,
    input  logic [NumBanks-1:0]             inj_used_i,

    // MBIST port
    input  logic                                mbist_en_i,
    input  logic                                mbist_req_i,
    input  logic                                mbist_we_i,
    input  logic [nj_pkg::TcdmBankIdxWidth-1:0] mbist_bank_i,
    input  logic [    nj_pkg::TcdmRowWidth-1:0] mbist_row_i,
    input  logic [   nj_pkg::TcdmCodeWidth-1:0] mbist_wdata_i,
    output logic [   nj_pkg::TcdmCodeWidth-1:0] mbist_rdata_o,
    output logic                                mbist_rvalid_o,

    // MBIST access of the banks
    output logic                                              bank_mbist_en_o,
    output logic [NumBanks-1:0]                               bank_mbist_req_o,
    output logic                                              bank_mbist_we_o,
    output logic [RowWidth-1:0]                               bank_mbist_row_o,
    output logic [nj_pkg::TcdmCodeWidth-1:0]                  bank_mbist_wdata_o,
    input  logic [NumBanks-1:0][nj_pkg::TcdmCodeWidth-1:0]    bank_mbist_rdata_i
);

  import nj_pkg::*;

  if ((NumBanks < 2) || (NumBanks > 32) || ((NumBanks & (NumBanks - 1)) != 0)) begin : gen_chk
    $error("nj_tcdm_ctrl: NumBanks must be a power of two from 2 to 32");
  end
  if ((Words < 2) || ((Words & (Words - 1)) != 0) || (RowWidth > TcdmRowWidth)) begin : gen_w
    $error("nj_tcdm_ctrl: Words must be a power of two of at most 512");
  end

  // ---------------------------------------------------------------------------------------
  // MBIST port registers
  // ---------------------------------------------------------------------------------------
  logic                     mbist_en_q;
  logic                     mbist_req_q;
  logic                     mbist_we_q;
  logic [TcdmBankIdxWidth-1:0] mbist_bank_q;
  logic [RowWidth-1:0]      mbist_row_q;
  logic [TcdmCodeWidth-1:0] mbist_wdata_q;
  logic                     mbist_rd_s1_q;
  logic [TcdmBankIdxWidth-1:0] mbist_rd_bank_s1_q;
  logic                     mbist_rvalid_q;
  logic [TcdmCodeWidth-1:0] mbist_rdata_q;
  logic [TcdmCodeWidth-1:0] mbist_rdata_sel;
  logic                     mbist_rd;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_mbist_ctrl
    if (!rst_ni) begin
      mbist_en_q     <= 1'b0;
      mbist_req_q    <= 1'b0;
      mbist_rd_s1_q  <= 1'b0;
      mbist_rvalid_q <= 1'b0;
    end else begin
      mbist_en_q     <= mbist_en_i;
      mbist_req_q    <= mbist_en_i && mbist_req_i;
      mbist_rd_s1_q  <= mbist_rd;
      mbist_rvalid_q <= mbist_rd_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin : proc_mbist_data
    if (mbist_en_i && mbist_req_i) begin
      mbist_we_q    <= mbist_we_i;
      mbist_bank_q  <= mbist_bank_i;
      mbist_row_q   <= mbist_row_i[RowWidth-1:0];
      mbist_wdata_q <= mbist_wdata_i;
    end
  end

  assign mbist_rd = mbist_en_q && mbist_req_q && !mbist_we_q;

  always_ff @(posedge clk_i) begin : proc_mbist_rd_bank
    if (mbist_rd) begin
      mbist_rd_bank_s1_q <= mbist_bank_q;
    end
  end

  always_comb begin : proc_mbist_rdata_sel
    mbist_rdata_sel = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (mbist_rd_bank_s1_q == TcdmBankIdxWidth'(b)) begin
        mbist_rdata_sel = bank_mbist_rdata_i[b];
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_mbist_rdata
    if (mbist_rd_s1_q) begin
      mbist_rdata_q <= mbist_rdata_sel;
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : gen_mbist_sel
    assign bank_mbist_req_o[b] = mbist_en_q && mbist_req_q &&
        (mbist_bank_q == TcdmBankIdxWidth'(b));
  end

  assign bank_mbist_en_o = mbist_en_q;
  assign bank_mbist_we_o = mbist_we_q;
  assign bank_mbist_row_o = mbist_row_q;
  assign bank_mbist_wdata_o = mbist_wdata_q;
  assign mbist_rvalid_o = mbist_rvalid_q;
  assign mbist_rdata_o = mbist_rdata_q;

  // Row bits above the bank's rows are not decoded.
  logic unused_mbist_row;
  if (RowWidth < TcdmRowWidth) begin : gen_unused_row
    assign unused_mbist_row = ^mbist_row_i[TcdmRowWidth-1:RowWidth];
  end else begin : gen_no_unused_row
    assign unused_mbist_row = 1'b0;
  end

  // ---------------------------------------------------------------------------------------
  // Memory initialization (power-on reset only)
  // ---------------------------------------------------------------------------------------
  logic                init_q;
  logic [RowWidth-1:0] init_row_q;

  always_ff @(posedge clk_i or negedge init_rst_ni) begin : proc_init
    if (!init_rst_ni) begin
      init_q     <= 1'b1;
      init_row_q <= '0;
    end else if (init_q && !mbist_en_q) begin
      init_row_q <= init_row_q + RowWidth'(1);
      if (init_row_q == '1) begin
        init_q <= 1'b0;
      end
    end
  end

  assign init_o = init_q && !mbist_en_q;
  assign init_row_o = init_row_q;
  assign hold_o = init_q || mbist_en_q;

  // ---------------------------------------------------------------------------------------
  // Scrub step timer and sweep tracking
  // ---------------------------------------------------------------------------------------
  logic [15:0]         step_count_q;
  logic [15:0]         step_reload;
  logic                step;
  logic [NumBanks-1:0] wrapped_q;
  logic [NumBanks-1:0] wrapped;
  logic                sweep_done_q;

  assign step_reload = (cfg_i.scrub_interval == 16'd0) ? 16'd0 : cfg_i.scrub_interval - 16'd1;
  assign step = cfg_i.scrub_enable && !hold_o && (step_count_q == 16'd0);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_step_count
    if (!rst_ni) begin
      step_count_q <= '0;
    end else if (!cfg_i.scrub_enable) begin
      step_count_q <= step_reload;
    end else if (!hold_o) begin
      step_count_q <= (step_count_q == 16'd0) ? step_reload : step_count_q - 16'd1;
    end
  end

  assign wrapped = wrapped_q | sweep_wrap_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_sweep
    if (!rst_ni) begin
      wrapped_q    <= '0;
      sweep_done_q <= 1'b0;
    end else begin
      wrapped_q    <= (&wrapped) ? '0 : wrapped;
      sweep_done_q <= &wrapped;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Error injection
  // ---------------------------------------------------------------------------------------
  logic inj_armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_inj
    if (!rst_ni) begin
      inj_armed_q <= 1'b0;
    end else if (cfg_i.inj_arm) begin
      inj_armed_q <= 1'b1;
    end else if (cfg_i.inj_disarm || (|inj_used_i)) begin
      inj_armed_q <= 1'b0;
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : gen_inj_sel
    assign inj_en_o[b] = inj_armed_q && (cfg_i.inj_bank == TcdmBankIdxWidth'(b));
  end

  // ---------------------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------------------
  nj_tcdm_status_t status_q;
  logic [TcdmEvtCountWidth-1:0] repairs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_repairs
    if (!rst_ni) begin
      repairs_q <= '0;
    end else begin
      repairs_q <= TcdmEvtCountWidth'($countones(repair_i));
    end
  end

  always_comb begin : proc_status
    status_q = '0;
    status_q.init_done = !init_q;
    status_q.mbist_active = mbist_en_q;
    status_q.inj_armed = inj_armed_q;
    status_q.sweep_done = sweep_done_q;
    status_q.repairs = repairs_q;
  end

  assign status_o = status_q;
  assign scrub_step_o = step;

  // The injection mask and the wait bound reach the banks directly from the control block.
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.inj_mask, cfg_i.scrub_wait};

endmodule
