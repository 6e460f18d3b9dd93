// nj_core_fetch: fetch stage of the integer core (PC register, park, fetch/decode register).
//
// pc_f leaves a register as the fetch request; the L0 answers in the same cycle. A hit is
// taken into the fetch/decode register when that register is free or consumed in this
// cycle (id_ready_i) and no redirect happens; pc_f then advances by 4. A miss holds pc_f.
// Redirects: from execute (mispredict, jalr, trap, mret, fence.i) with priority over the
// decode redirect (predicted-taken branch, jal); both discard this cycle's fetch. After
// reset the stage is parked until hart_ctrl run, then starts at boot_addr. Fetch is off
// while parked and while fence.i flushes the instruction caches or Debug Mode holds it
// (hold_i). The request's valid and parked_o leave straight from flops: the valid register
// is loaded with the next cycle's (not parked, not held), from hold_next_i; parked_o's flop
// drives only the output (the stage's logic uses its complement, running_q).
module nj_core_fetch (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // wake from park
    input  logic                         run_i,
    input  logic                  [31:0] boot_addr_i,
    output logic                         parked_o,       // for the hart status only
    output logic                         running_o,      // left park: !parked_o
    // L0 port
    output nj_pkg::nj_fetch_req_t        fetch_req_o,
    input  nj_pkg::nj_fetch_rsp_t        fetch_rsp_i,
    input  logic                         hold_i,
    input  logic                         hold_next_i,    // hold_i of the next cycle
    // redirects
    input  logic                         e_redirect_i,
    input  logic                  [31:0] e_target_i,
    input  logic                         d_redirect_i,
    input  logic                  [31:0] d_target_i,
    // fetch/decode register
    input  logic                         id_ready_i,     // decode consumes its instruction
    output logic                         id_valid_o,
    output logic                  [31:0] id_pc_o,
    output logic                  [31:0] id_instr_o,
    output logic                         id_err_o
);

  logic        parked_q;
  logic        running_q;
  logic        running_d;
  logic        fetch_valid_q;
  logic [31:0] pc_q;
  logic [31:0] pc_d;
  logic        id_valid_q;
  logic [31:0] id_pc_q;
  logic [31:0] id_instr_q;
  logic        id_err_q;
  logic        fetch_on;
  logic        accept;

  assign running_d = running_q || run_i;
  assign fetch_on = running_q && !hold_i;
  assign accept = fetch_on && fetch_rsp_i.valid && id_ready_i && !e_redirect_i && !d_redirect_i;

  always_comb begin : proc_pc_next
    pc_d = pc_q;
    if (!running_q) begin
      pc_d = boot_addr_i;
    end else if (e_redirect_i) begin
      pc_d = e_target_i;
    end else if (d_redirect_i) begin
      pc_d = d_target_i;
    end else if (accept) begin
      pc_d = pc_q + 32'd4;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ctrl_regs
    if (!rst_ni) begin
      parked_q      <= 1'b1;
      running_q     <= 1'b0;
      fetch_valid_q <= 1'b0;
      pc_q          <= '0;
      id_valid_q    <= 1'b0;
    end else begin
      parked_q      <= !running_d;
      running_q     <= running_d;
      fetch_valid_q <= running_d && !hold_next_i;
      pc_q <= pc_d;
      if (e_redirect_i || d_redirect_i) begin
        id_valid_q <= 1'b0;
      end else if (accept) begin
        id_valid_q <= 1'b1;
      end else if (id_ready_i) begin
        id_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_id_regs
    if (accept) begin
      id_pc_q    <= pc_q;
      id_instr_q <= fetch_rsp_i.instr;
      id_err_q   <= fetch_rsp_i.err;
    end
  end

  assign fetch_req_o.valid = fetch_valid_q;
  assign fetch_req_o.addr = pc_q;
  assign parked_o = parked_q;
  assign running_o = running_q;
  assign id_valid_o = id_valid_q;
  assign id_pc_o = id_pc_q;
  assign id_instr_o = id_instr_q;
  assign id_err_o = id_err_q;

endmodule
