// nj_debug_ctrl: run control of the debug module: dmcontrol, dmstatus, haltsum0, the
// per-hart halt request, resume request, resume ack and have-reset bits, and ndmreset.
//
// A dmcontrol write (wr_i) takes effect at the end of its cycle; dmactive = 0 clears the
// module state (except the have-reset bits). Writes while an abstract command is busy
// change only ndmreset and dmactive. A resume request is a level per hart, set by a
// resumereq write for a halted hart and cleared when the hart is seen running, which sets
// its resume ack bit. Reads are combinational from registers (the hart status inputs
// are registers of the cores). ndmresetpending is 1 while ndmreset is 1, while the
// system reset is requested or held (rst_held_i, a register of the reset tree) and for
// three cycles after both (the release of the reset synchronizers).
module nj_debug_ctrl #(
    parameter int unsigned NumHarts = 8
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // DMI write of dmcontrol
    input  logic                      wr_i,
    input  logic               [31:0] wdata_i,
    input  logic                      busy_i,       // abstract command busy
    // hart status
    input  logic [NumHarts-1:0]       halted_i,
    // system reset held after ndmreset (cluster domain)
    input  logic                      rst_held_i,
    // state
    output logic                      dmactive_o,
    output logic                      ndmreset_o,
    output logic [nj_debug_pkg::HartSelLen-1:0] hartsel_o,
    output logic                      sel_exists_o,
    output logic [NumHarts-1:0]       haltreq_o,
    output logic [NumHarts-1:0]       resumereq_o,
    // read values
    output logic               [31:0] dmcontrol_o,
    output logic               [31:0] dmstatus_o,
    output logic               [31:0] haltsum0_o
);

  import nj_debug_pkg::*;

  localparam int unsigned SelW = HartSelLen;

  if (NumHarts > 32 || NumHarts > (1 << SelW) - 1) begin : gen_harts_check
    $error("nj_debug_ctrl: at most 15 harts (hartsel has 4 bits, haltsum0 32)");
  end

  logic                dmactive_q;
  logic                ndmreset_q;
  logic [         2:0] ndmreset_dly_q;
  logic [    SelW-1:0] hartsel_q;
  logic [NumHarts-1:0] haltreq_q;
  logic [NumHarts-1:0] resumereq_q;
  logic [NumHarts-1:0] resumeack_q;
  logic [NumHarts-1:0] havereset_q;

  logic [    SelW-1:0] sel_new;
  logic [NumHarts-1:0] sel_new_onehot;
  logic [NumHarts-1:0] sel_onehot;
  logic                active_wr;
  logic                hart_wr;
  logic                sel_exists;
  logic                sel_halted;
  logic                sel_havereset;
  logic                sel_resumeack;

  assign active_wr = wr_i && dmactive_q && wdata_i[DmcDmactive];
  // Hart-directed fields apply to the new hartsel and are ignored while busy.
  assign hart_wr = active_wr && !busy_i;
  assign sel_new = hart_wr ? wdata_i[DmcHartselLo+:SelW] : hartsel_q;

  always_comb begin : proc_onehot
    for (int unsigned h = 0; h < NumHarts; h++) begin
      sel_new_onehot[h] = (32'(sel_new) == h);
      sel_onehot[h] = (32'(hartsel_q) == h);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_dm_regs
    if (!rst_ni) begin
      dmactive_q     <= 1'b0;
      ndmreset_q     <= 1'b0;
      ndmreset_dly_q <= '0;
      hartsel_q      <= '0;
      haltreq_q      <= '0;
      resumereq_q    <= '0;
      resumeack_q    <= '0;
    end else begin
      ndmreset_dly_q <= {ndmreset_dly_q[1:0], ndmreset_q || rst_held_i};
      // A resume request ends when its hart is seen running.
      for (int unsigned h = 0; h < NumHarts; h++) begin
        if (resumereq_q[h] && !halted_i[h]) begin
          resumereq_q[h] <= 1'b0;
          resumeack_q[h] <= 1'b1;
        end
      end
      if (wr_i) begin
        dmactive_q <= wdata_i[DmcDmactive];
        if (!wdata_i[DmcDmactive] || !dmactive_q) begin
          ndmreset_q  <= 1'b0;
          hartsel_q   <= '0;
          haltreq_q   <= '0;
          resumereq_q <= '0;
          resumeack_q <= '0;
        end else begin
          ndmreset_q <= wdata_i[DmcNdmreset];
          hartsel_q  <= sel_new;
        end
      end
      if (hart_wr) begin
        for (int unsigned h = 0; h < NumHarts; h++) begin
          if (sel_new_onehot[h]) begin
            haltreq_q[h] <= wdata_i[DmcHaltreq];
            if (wdata_i[DmcResumereq] && !wdata_i[DmcHaltreq]) begin
              resumeack_q[h] <= 1'b0;
              resumereq_q[h] <= halted_i[h];
            end
          end
        end
      end
    end
  end

  // Have-reset: set at power-on and while ndmreset holds the harts in reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_havereset
    if (!rst_ni) begin
      havereset_q <= '1;
    end else begin
      for (int unsigned h = 0; h < NumHarts; h++) begin
        if (ndmreset_q) begin
          havereset_q[h] <= 1'b1;
        end else if (hart_wr && sel_new_onehot[h] && wdata_i[DmcAckhavereset]) begin
          havereset_q[h] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Read values for the selected hart
  // ---------------------------------------------------------------------------------------
  assign sel_exists = (32'(hartsel_q) < NumHarts);
  assign sel_halted = |(sel_onehot & halted_i);
  assign sel_havereset = |(sel_onehot & havereset_q);
  assign sel_resumeack = |(sel_onehot & resumeack_q);

  always_comb begin : proc_read
    dmcontrol_o = '0;
    dmcontrol_o[DmcHartselLo+:SelW] = hartsel_q;
    dmcontrol_o[DmcNdmreset] = ndmreset_q;
    dmcontrol_o[DmcDmactive] = dmactive_q;

    dmstatus_o = '0;
    dmstatus_o[24] = ndmreset_q || rst_held_i || (|ndmreset_dly_q);  // ndmresetpending
    dmstatus_o[19] = sel_havereset;  // allhavereset
    dmstatus_o[18] = sel_havereset;  // anyhavereset
    dmstatus_o[17] = sel_resumeack;  // allresumeack
    dmstatus_o[16] = sel_resumeack;  // anyresumeack
    dmstatus_o[15] = !sel_exists;  // allnonexistent
    dmstatus_o[14] = !sel_exists;  // anynonexistent
    dmstatus_o[11] = sel_exists && !sel_halted;  // allrunning
    dmstatus_o[10] = sel_exists && !sel_halted;  // anyrunning
    dmstatus_o[9] = sel_halted;  // allhalted
    dmstatus_o[8] = sel_halted;  // anyhalted
    dmstatus_o[7] = 1'b1;  // authenticated
    dmstatus_o[3:0] = DmVersion;

    haltsum0_o = 32'(halted_i);
  end

  assign dmactive_o = dmactive_q;
  assign ndmreset_o = ndmreset_q;
  assign hartsel_o = hartsel_q;
  assign sel_exists_o = sel_exists;
  assign haltreq_o = haltreq_q;
  assign resumereq_o = resumereq_q;

endmodule
